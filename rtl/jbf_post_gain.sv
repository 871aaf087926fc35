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

    // Token from the token pipe and filter result from the product pipe
    input out_kind_e                  ctrl_gain_kind_q,
    input logic        [   BeamW-1:0] ctrl_gain_beam_q,
    input logic                       ctrl_gain_first_q,
    input logic                       ctrl_gain_last_q,
    input logic                       ctrl_gain_wide_q,
    input logic        [OutGainW-1:0] ctrl_gain_out_gain_q,
    input logic signed [   DataW-1:0] mac_gain_i_q,
    input logic signed [   DataW-1:0] mac_gain_q_q,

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
    logic [BeamW-1:0] beam;
    logic sample_first;
    logic sample_last;
    logic wide;
  } post_token_t;

  // The kind of each stage is its valid
  out_kind_e gain_kind_a_q;
  out_kind_e gain_kind_b_q;
  out_kind_e gain_kind_c_q;
  logic ctrl_gain_valid;
  logic ctrl_gain_sample;
  logic gain_valid_a;
  logic gain_sample_a;
  logic gain_valid_b;
  logic gain_sample_b;
  logic gain_valid_c;
  logic gain_sample_c;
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

  // Decode the stage valids
  always_comb begin
    ctrl_gain_valid = ctrl_gain_kind_q != OutIdle;
    ctrl_gain_sample = ctrl_gain_kind_q == OutSample;
    gain_valid_a = gain_kind_a_q != OutIdle;
    gain_sample_a = gain_kind_a_q == OutSample;
    gain_valid_b = gain_kind_b_q != OutIdle;
    gain_sample_b = gain_kind_b_q == OutSample;
    gain_valid_c = gain_kind_c_q != OutIdle;
    gain_sample_c = gain_kind_c_q == OutSample;
  end

  // Carry the token kinds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_kind_a_q <= OutIdle;
      gain_kind_b_q <= OutIdle;
      gain_kind_c_q <= OutIdle;
    end else begin
      gain_kind_a_q <= ctrl_gain_kind_q;
      gain_kind_b_q <= gain_kind_a_q;
      gain_kind_c_q <= gain_kind_b_q;
    end
  end

  // Carry the token fields with their kind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_token_a_q <= '0;
    end else if (ctrl_gain_valid) begin
      gain_token_a_q.beam <= ctrl_gain_beam_q;
      gain_token_a_q.sample_first <= ctrl_gain_first_q;
      gain_token_a_q.sample_last <= ctrl_gain_last_q;
      gain_token_a_q.wide <= ctrl_gain_wide_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_token_b_q <= '0;
    end else if (gain_valid_a) begin
      gain_token_b_q <= gain_token_a_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_token_c_q <= '0;
    end else if (gain_valid_b) begin
      gain_token_c_q <= gain_token_b_q;
    end
  end

  // Apply the output gain
  always_ff @(posedge clk) begin
    if (ctrl_gain_sample) begin
      gain_hi_i_q <= GainProductW'($signed(
          mac_gain_i_q[DataW-1:GainLoW]
      ) * $signed(
          {1'b0, ctrl_gain_out_gain_q}
      ));
      gain_hi_q_q <= GainProductW'($signed(
          mac_gain_q_q[DataW-1:GainLoW]
      ) * $signed(
          {1'b0, ctrl_gain_out_gain_q}
      ));
      gain_lo_i_q <= mac_gain_i_q[GainLoW-1:0] * ctrl_gain_out_gain_q;
      gain_lo_q_q <= mac_gain_q_q[GainLoW-1:0] * ctrl_gain_out_gain_q;
    end
  end

  // Add the products, and beside the sum round the low bits of the wide value
  always_ff @(posedge clk) begin
    if (gain_sample_a) begin
      gain_sum_i_q <= gain_hi_i_q + GainProductW'(gain_lo_i_q >> GainLoW);
      gain_sum_q_q <= gain_hi_q_q + GainProductW'(gain_lo_q_q >> GainLoW);
      gain_exact_i_q <= gain_lo_i_q[GainLoW-1:0] == '0;
      gain_exact_q_q <= gain_lo_q_q[GainLoW-1:0] == '0;
      {gain_wide_carry_i_q, gain_wide_low_i_q} <= round_wide_low(gain_lo_i_q, gain_hi_i_q < 0);
      {gain_wide_carry_q_q, gain_wide_low_q_q} <= round_wide_low(gain_lo_q_q, gain_hi_q_q < 0);
    end
  end

  // Round in the token's format: output LSB, or 2^-16 output LSB in the wide format
  always_ff @(posedge clk) begin
    if (gain_sample_b) begin
      if (gain_token_b_q.wide) begin
        gain_round_i_q <= {gain_sum_i_q + GainProductW'(gain_wide_carry_i_q), gain_wide_low_i_q};
        gain_round_q_q <= {gain_sum_q_q + GainProductW'(gain_wide_carry_q_q), gain_wide_low_q_q};
      end else begin
        gain_round_i_q <= WideRoundW'(round_gain(gain_sum_i_q, gain_exact_i_q));
        gain_round_q_q <= WideRoundW'(round_gain(gain_sum_q_q, gain_exact_q_q));
      end
    end
  end

  // Saturate to the clamp of the format. The 16-bit value leaves sign-extended.
  always_comb begin
    sat_hit_i = clamp_hit(gain_round_i_q, gain_token_c_q.wide);
    sat_hit_q = clamp_hit(gain_round_q_q, gain_token_c_q.wide);
    sat_i = clamp_out(gain_round_i_q, gain_token_c_q.wide);
    sat_q = clamp_out(gain_round_q_q, gain_token_c_q.wide);
  end

  // Register the output. Kind and saturation pulse load every cycle, the rest with a token.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_out_sample_q.kind <= OutIdle;
      post_all_saturated_q   <= 1'b0;
    end else begin
      post_out_sample_q.kind <= gain_kind_c_q;
      post_all_saturated_q   <= gain_sample_c && (sat_hit_i || sat_hit_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_out_sample_q.beam <= '0;
      post_out_sample_q.sample_first <= 1'b0;
      post_out_sample_q.sample_last <= 1'b0;
      post_out_sample_q.wide <= 1'b0;
      post_out_sample_q.i <= '0;
      post_out_sample_q.q <= '0;
    end else if (gain_valid_c) begin
      post_out_sample_q.beam <= gain_token_c_q.beam;
      post_out_sample_q.sample_first <= gain_token_c_q.sample_first;
      post_out_sample_q.sample_last <= gain_token_c_q.sample_last;
      post_out_sample_q.wide <= gain_token_c_q.wide;
      post_out_sample_q.i <= gain_sample_c ? sat_i : '0;
      post_out_sample_q.q <= gain_sample_c ? sat_q : '0;
    end
  end
endmodule
