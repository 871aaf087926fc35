// Pipelined reciprocal

module jbf_recip #(
    parameter int unsigned InW = 24,
    parameter int unsigned PayloadW = 1,
    parameter int unsigned MantW = 16,
    localparam int unsigned ShiftW = $clog2(InW)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic [     InW-1:0] in_value,
    input  logic [PayloadW-1:0] in_payload,
    output logic                out_valid,
    output logic [   MantW-1:0] out_mantissa,
    output logic [  ShiftW-1:0] out_shift,
    output logic [PayloadW-1:0] out_payload
);

  localparam int unsigned Stages = 7;
  localparam int unsigned ProductW = 2 * MantW;
  localparam int unsigned SeedIndexW = 4;

  // Seed at the midpoints of sixteen steps of [1, 2), round(2^(MantW+4) / (33 + 2i))
  function automatic logic [MantW-1:0] seed_value(input int unsigned index);
    longint unsigned divisor;
    divisor = 64'(33 + 2 * index);
    return MantW'(((64'd1 << (MantW + 5)) + divisor) / (2 * divisor));
  endfunction

  localparam logic [MantW-1:0] Seed[2**SeedIndexW] = '{
      seed_value(0),
      seed_value(1),
      seed_value(2),
      seed_value(3),
      seed_value(4),
      seed_value(5),
      seed_value(6),
      seed_value(7),
      seed_value(8),
      seed_value(9),
      seed_value(10),
      seed_value(11),
      seed_value(12),
      seed_value(13),
      seed_value(14),
      seed_value(15)
  };

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][PayloadW-1:0] payload_q;
  logic [Stages-1:1][ShiftW-1:0] shift_q;

  logic [ShiftW-1:0] lead_one;
  logic [InW-1:0] value_1_q;
  logic [MantW-1:0] norm_value;
  // Bits above the mantissa are always zero after the shift.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [InW+MantW-2:0] norm_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MantW-1:0] mant_2_q;
  logic [MantW-1:0] mant_3_q;
  logic [MantW-1:0] mant_4_q;
  logic [MantW-1:0] mant_5_q;
  logic [MantW-1:0] estimate_3_q;
  logic [MantW-1:0] estimate_4_q;
  logic [MantW-1:0] estimate_5_q;
  logic [MantW-1:0] estimate_6_q;
  // Only bits 2 MantW - 2 to MantW - 1 of the products form the error term.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductW-1:0] product_4_q;
  logic [ProductW-1:0] product_6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MantW-1:0] error_4;
  logic [MantW-1:0] error_6;
  logic [ProductW-1:0] refine_5;
  logic [ProductW-1:0] refine_7;

  // Track valid operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  // Carry payload and shift
  always_ff @(posedge clk) begin
    if (in_valid) begin
      payload_q[0] <= in_payload;
    end
    for (int stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage-1]) begin
        payload_q[stage] <= payload_q[stage-1];
      end
    end
    for (int stage = 2; stage < Stages; stage++) begin
      if (valid_q[stage-1]) begin
        shift_q[stage] <= shift_q[stage-1];
      end
    end
  end

  // Capture the operand, zero as one
  always_ff @(posedge clk) begin
    if (in_valid) begin
      value_1_q <= (in_value == '0) ? InW'(1) : in_value;
    end
  end

  // Find the leading one
  always_comb begin
    lead_one = '0;
    for (int bit_index = 0; bit_index < InW; bit_index++) begin
      if (value_1_q[bit_index]) begin
        lead_one = ShiftW'(bit_index);
      end
    end
  end

  assign norm_wide  = {value_1_q, (MantW - 1)'(0)} >> lead_one;
  assign norm_value = norm_wide[MantW-1:0];

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      mant_2_q   <= norm_value;
      shift_q[1] <= lead_one;
    end
  end

  // Look up the seed
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      mant_3_q     <= mant_2_q;
      estimate_3_q <= Seed[mant_2_q[MantW-2-:SeedIndexW]];
    end
  end

  // Refine once
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      mant_4_q     <= mant_3_q;
      estimate_4_q <= estimate_3_q;
      product_4_q  <= mant_3_q * estimate_3_q;
    end
  end

  // The error term 2 - m y is taken as the ones' complement of the product,
  // which is one LSB low at most and needs no subtractor.
  assign error_4  = ~product_4_q[ProductW-2:MantW-1];
  assign refine_5 = estimate_4_q * error_4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      mant_5_q     <= mant_4_q;
      estimate_5_q <= MantW'(refine_5 >> (MantW - 1));
    end
  end

  // Refine twice
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      estimate_6_q <= estimate_5_q;
      product_6_q  <= mant_5_q * estimate_5_q;
    end
  end

  assign error_6  = ~product_6_q[ProductW-2:MantW-1];
  assign refine_7 = estimate_6_q * error_6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      out_mantissa <= MantW'(refine_7 >> (MantW - 1));
    end
  end

  assign out_valid   = valid_q[Stages-1];
  assign out_shift   = shift_q[Stages-1];
  assign out_payload = payload_q[Stages-1];

endmodule
