// Pipelined signed multiplier for the geometry unit

module jbf_delay_mult #(
    parameter int unsigned InW = 25,
    parameter int unsigned SplitW = 12,
    localparam int unsigned OutW = 2 * InW
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic signed [ InW-1:0] in_a,
    input  logic signed [ InW-1:0] in_b,
    output logic                   out_valid,
    output logic signed [OutW-1:0] out_product
);

  localparam int unsigned HighW = InW - SplitW;
  localparam int unsigned LowProductW = 2 * SplitW;
  localparam int unsigned CrossW = HighW + SplitW + 1;
  localparam int unsigned HighProductW = 2 * HighW;
  localparam int unsigned MiddleW = CrossW + 1;
  localparam int unsigned UpperW = OutW - 2 * SplitW;

  logic [4:0] valid_q;

  logic signed [InW-1:0] a_q;
  logic signed [InW-1:0] b_q;

  logic signed [HighW-1:0] a_high;
  logic signed [HighW-1:0] b_high;
  logic [SplitW-1:0] a_low;
  logic [SplitW-1:0] b_low;

  logic [LowProductW-1:0] low_low_q1;
  logic signed [CrossW-1:0] high_low_q1;
  logic signed [CrossW-1:0] low_high_q1;
  logic signed [HighProductW-1:0] high_high_q1;

  logic [LowProductW-1:0] low_low_q2;
  logic signed [MiddleW-1:0] middle_q2;
  logic signed [HighProductW-1:0] high_high_q2;

  logic signed [MiddleW:0] carry_sum_d3;
  logic [SplitW-1:0] bits_low_q3;
  logic signed [MiddleW:0] carry_sum_q3;
  logic signed [HighProductW-1:0] high_high_q3;

  logic signed [UpperW-1:0] upper_d4;

  // Valid chain for the datapath enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], in_valid};
    end
  end

  assign out_valid = valid_q[4];

  // Register the operands
  always_ff @(posedge clk) begin
    if (in_valid) begin
      a_q <= in_a;
      b_q <= in_b;
    end
  end

  // Split each operand into a signed high and an unsigned low part
  assign a_high = a_q[InW-1:SplitW];
  assign b_high = b_q[InW-1:SplitW];
  assign a_low  = a_q[SplitW-1:0];
  assign b_low  = b_q[SplitW-1:0];

  // Form the four partial products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      low_low_q1   <= a_low * b_low;
      high_low_q1  <= a_high * $signed({1'b0, b_low});
      low_high_q1  <= $signed({1'b0, a_low}) * b_high;
      high_high_q1 <= a_high * b_high;
    end
  end

  // Add the cross terms
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      low_low_q2 <= low_low_q1;
      middle_q2 <= MiddleW'(high_low_q1) + MiddleW'(low_high_q1);
      high_high_q2 <= high_high_q1;
    end
  end

  // Fold the upper half of the low product into the middle term
  assign carry_sum_d3 = (MiddleW + 1)'(middle_q2) + (MiddleW + 1)'(low_low_q2[LowProductW-1:SplitW]);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      bits_low_q3  <= low_low_q2[SplitW-1:0];
      carry_sum_q3 <= carry_sum_d3;
      high_high_q3 <= high_high_q2;
    end
  end

  // Add the high product to the middle carry
  assign upper_d4 = UpperW'(high_high_q3) + UpperW'(carry_sum_q3 >>> SplitW);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      out_product <= {upper_d4, carry_sum_q3[SplitW-1:0], bits_low_q3};
    end
  end

endmodule
