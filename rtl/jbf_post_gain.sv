// Post filter output gain and saturation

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
    input logic        [OutGainW-1:0] result_gain,
    input logic signed [   DataW-1:0] result_i_q,
    input logic signed [   DataW-1:0] result_q_q,

    output out_sample_t post_out_sample_q,
    output logic        post_all_saturated_q
);

  // Output gain, unsigned 8.8
  localparam int unsigned OutGainFracW = 8;
  localparam int unsigned GainLoW = DataW - 16;
  localparam int unsigned GainProductW = 32;
  localparam int unsigned GainShift = DataFracW + OutGainFracW - GainLoW;
  localparam logic signed [GainProductW-1:0] GainHalf = GainProductW'(1) <<< (GainShift - 1);
  localparam int unsigned RoundedW = GainProductW - GainShift;

  typedef struct packed {
    out_kind_e kind;
    logic [BeamW-1:0] beam;
    logic sample_first;
    logic sample_last;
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
  logic signed [RoundedW-1:0] gain_round_i_q;
  logic signed [RoundedW-1:0] gain_round_q_q;
  logic signed [IqW-1:0] sat_i;
  logic signed [IqW-1:0] sat_q;
  logic sat_hit_i;
  logic sat_hit_q;

  // Round half away from zero. A negative sum whose discarded low product bits are all zero
  // takes one less bias, so that a negative half also rounds away from zero.
  function automatic logic signed [RoundedW-1:0] round_gain(
      input logic signed [GainProductW-1:0] sum, input logic exact);
    logic signed [GainProductW-1:0] bias;
    logic signed [GainProductW-1:0] biased;
    bias   = (sum < 0 && exact) ? GainHalf - GainProductW'(1) : GainHalf;
    biased = sum + bias;
    return RoundedW'(biased >>> GainShift);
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

    gain_sum_i_q <= gain_hi_i_q + GainProductW'(gain_lo_i_q >> GainLoW);
    gain_sum_q_q <= gain_hi_q_q + GainProductW'(gain_lo_q_q >> GainLoW);
    gain_exact_i_q <= gain_lo_i_q[GainLoW-1:0] == '0;
    gain_exact_q_q <= gain_lo_q_q[GainLoW-1:0] == '0;

    gain_round_i_q <= round_gain(gain_sum_i_q, gain_exact_i_q);
    gain_round_q_q <= round_gain(gain_sum_q_q, gain_exact_q_q);
  end

  // Saturate to the output width
  always_comb begin
    sat_hit_i = gain_round_i_q > RoundedW'(32767) || gain_round_i_q < -RoundedW'(32768);
    sat_hit_q = gain_round_q_q > RoundedW'(32767) || gain_round_q_q < -RoundedW'(32768);
    sat_i = IqW'(gain_round_i_q);
    sat_q = IqW'(gain_round_q_q);
    if (gain_round_i_q > RoundedW'(32767)) begin
      sat_i = 16'sh7fff;
    end else if (gain_round_i_q < -RoundedW'(32768)) begin
      sat_i = -16'sh8000;
    end
    if (gain_round_q_q > RoundedW'(32767)) begin
      sat_q = 16'sh7fff;
    end else if (gain_round_q_q < -RoundedW'(32768)) begin
      sat_q = -16'sh8000;
    end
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
      post_out_sample_q.i <= (gain_token_c_q.kind == OutSample) ? sat_i : '0;
      post_out_sample_q.q <= (gain_token_c_q.kind == OutSample) ? sat_q : '0;
      post_all_saturated_q <= (gain_token_c_q.kind == OutSample) && (sat_hit_i || sat_hit_q);
    end
  end
endmodule
