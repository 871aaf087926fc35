// Post filter unit harness wrapper

module tb_post
  import jbf_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic [       1:0] decim_log2,
    input  logic [      15:0] out_gain,
    input  logic              wide,
    input  logic              fire,
    input  logic [DepthW-1:0] depth,
    input  logic [       1:0] beam_count_m1,
    input  logic [       1:0] in_kind,
    input  logic [ BeamW-1:0] in_beam,
    input  logic              in_first,
    input  logic              in_last,
    input  logic [      31:0] in_i,
    input  logic [      31:0] in_q,
    output logic [       1:0] out_kind,
    output logic [ BeamW-1:0] out_beam,
    output logic              out_first,
    output logic              out_last,
    output logic              out_wide,
    output logic [      31:0] out_i,
    output logic [      31:0] out_q,
    output logic              saturated,
    output logic [       7:0] hb2_taps,
    output logic [       7:0] hb2_frac,
    output logic [ 64*32-1:0] hb2_coeff
);

  cfg_t cfg;
  line_desc_t line;
  beam_sample_t sample;
  out_sample_t result;

  // Assemble the unit's structured inputs
  always_comb begin
    cfg = '0;
    cfg.decim_log2 = decim_log2;
    cfg.out_gain = out_gain;
    cfg.out_wide = wide;
    line = '0;
    line.scan.depth = depth;
    line.scan.beam_count_m1 = beam_count_m1;
    sample.kind = beam_kind_e'(in_kind);
    sample.beam = in_beam;
    sample.sample_first = in_first;
    sample.sample_last = in_last;
    sample.i = in_i;
    sample.q = in_q;
  end

  jbf_post u_post (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_post_cfg_q     (post_cfg(cfg)),
      .seq_all_fire_q      (fire),
      .seq_all_line_q      (line),
      .sum_post_sample_q   (sample),
      .post_out_sample_q   (result),
      .post_all_saturated_q(saturated)
  );

  assign out_kind = result.kind;
  assign out_beam = result.beam;
  assign out_first = result.sample_first;
  assign out_last = result.sample_last;
  assign out_wide = result.wide;
  assign out_i = result.i;
  assign out_q = result.q;

  // Publish the HB2 table so the reference model filters with the same coefficients
  assign hb2_taps = 8'(jbf_filter_pkg::Hb2Taps);
  assign hb2_frac = 8'(jbf_filter_pkg::Hb2FracW);
  always_comb begin
    hb2_coeff = '0;
    for (int k = 0; k < jbf_filter_pkg::Hb2Taps; k++) begin
      hb2_coeff[k*32+:32] = 32'(signed'(jbf_filter_pkg::Hb2Coeff[k]));
    end
  end

endmodule
