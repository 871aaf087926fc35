// Demodulator mixer

module jbf_demod_mix
  import jbf_filter_pkg::*;
  import jbf_demod_pkg::*;
(
    input  logic                    clk,
    input  logic signed [TrimW-1:0] trim_mix_sample_q7,
    input  logic signed [ NcoW-1:0] nco_mix_lo_q6,
    output logic signed [  HbW-1:0] mix_hb1_sample_q9
);

  // The mixer splits the NCO word into a signed high part and an unsigned
  // low part, so that each product stays within one multiplier stage
  localparam int unsigned MixSplitW = 9;
  localparam int unsigned MixLowW = TrimW + MixSplitW + 1;
  localparam int unsigned MixLowKeepW = MixLowW - MixSplitW;
  localparam int unsigned MixFracW = 16;
  localparam int unsigned MixShift = MixFracW - MixSplitW;
  localparam int unsigned MixSumW = HbW + MixShift;

  logic signed [NcoW-1:0] lo_q7;
  logic signed [MixSumW-1:0] mix_high_d7;
  // The low bits of the low product cannot carry into the rounded result
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [MixLowW-1:0] mix_low_d7;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [MixSumW-1:0] mix_high_q8;
  logic signed [MixLowKeepW-1:0] mix_low_q8;
  logic signed [MixSumW-1:0] mix_sum_d8;
  logic signed [HbW-1:0] mix_value_d8;

  // Take the shared NCO into a register of this mixer
  always_ff @(posedge clk) begin
    lo_q7 <= nco_mix_lo_q6;
  end

  // Mix down with the shared NCO, in two partial products. The trim and the
  // NCO are saturated to 19 and 18 bits, so the rounded product stays within
  // +-524,284 and every sum is kept only to the half-band width.
  assign mix_high_d7  = MixSumW'(trim_mix_sample_q7 * signed'(lo_q7[NcoW-1:MixSplitW]));
  assign mix_low_d7   = trim_mix_sample_q7 * signed'({1'b0, lo_q7[MixSplitW-1:0]});

  // Add the rounding half of the 16-bit shift at the split position
  assign mix_sum_d8   = mix_high_q8 + MixSumW'(mix_low_q8) + MixSumW'(1 << (MixShift - 1));
  assign mix_value_d8 = HbW'(mix_sum_d8 >>> MixShift);

  always_ff @(posedge clk) begin
    mix_high_q8 <= mix_high_d7;
    mix_low_q8 <= mix_low_d7[MixLowW-1:MixSplitW];
    mix_hb1_sample_q9 <= mix_value_d8;
  end

endmodule
