// Demodulator second half-band MAC

module jbf_demod_hb2_mac
  import jbf_pkg::*;
  import jbf_filter_pkg::*;
  import jbf_demod_pkg::*;
#(
    localparam int unsigned PairsPerStep = 2
) (
    input  logic                                         clk,
    input  logic        [PairsPerStep-1:0][    PreW-1:0] line_mac_pair_h2,
    input  logic signed [        PreW-1:0]               line_mac_centre_q,
    input  logic        [PairsPerStep-1:0][HbCoeffW-1:0] ctrl_lane_hb2_coeff_h2,
    input  logic                                         ctrl_lane_acc_valid_h4,
    input  logic                                         ctrl_lane_acc_first_h4,
    input  logic                                         ctrl_lane_last_h5,
    output logic signed [         IqW-1:0]               mac_lane_sample_q,
    output logic                                         mac_lane_clip_q
);

  logic signed [HbProdW-1:0] hb2_prod_h3[PairsPerStep];
  logic signed [AccW-1:0] hb2_sum_h4;
  logic signed [AccW-1:0] hb2_acc_q;
  logic signed [AccW-1:0] hb2_centre_term_d;
  logic signed [AccW-1:0] hb2_value_d;

  // HB2 products and pair sum
  always_ff @(posedge clk) begin
    for (int s = 0; s < PairsPerStep; s++) begin
      hb2_prod_h3[s] <= signed'(line_mac_pair_h2[s]) * signed'(ctrl_lane_hb2_coeff_h2[s][TapCoeffW-1:0]);
    end
    hb2_sum_h4 <= AccW'(hb2_prod_h3[0]) + AccW'(hb2_prod_h3[1]);
  end

  assign hb2_centre_term_d = AccW'(signed'({line_mac_centre_q, (HbFracW - 1)'(0)}));

  // HB2 accumulate, rounding folded into the centre tap
  always_ff @(posedge clk) begin
    if (ctrl_lane_acc_valid_h4) begin
      hb2_acc_q <= (ctrl_lane_acc_first_h4 ? hb2_centre_term_d : hb2_acc_q) + hb2_sum_h4;
    end
  end

  // Round and clip the baseband sample, and flag it if the clip changes it
  assign hb2_value_d = hb2_acc_q >>> OutShift;

  always_ff @(posedge clk) begin
    if (ctrl_lane_last_h5) begin
      mac_lane_sample_q <= clip_iq(hb2_value_d);
      mac_lane_clip_q   <= hb2_value_d > AccW'(IqMax) || hb2_value_d < AccW'(IqMin);
    end
  end

endmodule
