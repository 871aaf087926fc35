// Pipelined signed multiplier for transmit geometry

module jbf_tx_mul #(
    parameter int unsigned AW = 26,
    parameter int unsigned BW = 24,
    parameter int unsigned RoundShift = 22,
    localparam int unsigned PW = AW + BW
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic                 in_round,
    input  logic signed [AW-1:0] in_a,
    input  logic signed [BW-1:0] in_b,
    output logic                 out_valid,
    output logic signed [PW-1:0] out_product
);

  localparam int unsigned SplitW = 12;
  localparam int unsigned AHighW = AW - SplitW;
  localparam int unsigned BHighW = BW - SplitW;
  localparam int unsigned CrossW = AHighW + SplitW + 2;
  localparam int unsigned LowSumW = 2 * SplitW + 1;
  localparam int unsigned HighW = PW - 2 * SplitW;
  localparam int unsigned Stages = 5;

  logic [Stages-1:0] valid_q;
  logic [Stages-2:0] round_q;
  logic signed [PW-RoundShift-1:0] rounded;

  logic signed [AHighW+BHighW-1:0] high_high_s1_q;
  logic signed [AHighW+SplitW:0] high_low_s1_q;
  logic signed [BHighW+SplitW:0] low_high_s1_q;
  logic [2*SplitW-1:0] low_low_s1_q;

  logic signed [CrossW-1:0] cross_s2_q;
  logic signed [PW-1:0] base_s2_q;

  logic [LowSumW-1:0] low_s3_q;
  logic signed [HighW-1:0] base_high_s3_q;
  logic signed [CrossW-SplitW-1:0] cross_high_s3_q;

  logic signed [PW-1:0] product_s4_q;

  // Track valid and the rounding request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      round_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
      round_q <= {round_q[Stages-3:0], in_round};
    end
  end

  // Form four partial products of at most 14 x 13 bits
  always_ff @(posedge clk) begin
    if (in_valid) begin
      high_high_s1_q <= $signed(in_a[AW-1:SplitW]) * $signed(in_b[BW-1:SplitW]);
      high_low_s1_q  <= $signed(in_a[AW-1:SplitW]) * $signed({1'b0, in_b[SplitW-1:0]});
      low_high_s1_q  <= $signed({1'b0, in_a[SplitW-1:0]}) * $signed(in_b[BW-1:SplitW]);
      low_low_s1_q   <= in_a[SplitW-1:0] * in_b[SplitW-1:0];
    end
  end

  // Add the cross terms
  // The outer terms do not overlap, so they are concatenated.
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      cross_s2_q <= CrossW'(high_low_s1_q) + CrossW'(low_high_s1_q);
      base_s2_q  <= {high_high_s1_q, low_low_s1_q};
    end
  end

  // Add the lower half
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      low_s3_q <= {1'b0, base_s2_q[2*SplitW-1:0]} + {1'b0, cross_s2_q[SplitW-1:0], SplitW'(0)};
      base_high_s3_q <= base_s2_q[PW-1:2*SplitW];
      cross_high_s3_q <= cross_s2_q[CrossW-1:SplitW];
    end
  end

  // Add the upper half with the carry
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      product_s4_q <= {
        base_high_s3_q + HighW'(cross_high_s3_q) + HighW'(low_s3_q[LowSumW-1]),
        low_s3_q[LowSumW-2:0]
      };
    end
  end

  // Round half up to the kept bits when asked
  assign rounded = $signed(
      product_s4_q[PW-1:RoundShift]
  ) + (PW - RoundShift)'(product_s4_q[RoundShift-1]);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      if (round_q[3]) begin
        out_product <= PW'(rounded);
      end else begin
        out_product <= product_s4_q;
      end
    end
  end

  assign out_valid = valid_q[Stages-1];

endmodule
