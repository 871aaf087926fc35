// Restoring divider of the read-lag bound

module jbf_delay_divide #(
    parameter int unsigned Width = 30,
    parameter int unsigned QuotientW = 21,
    localparam int unsigned StepW = $clog2(QuotientW)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic                 cancel,
    input  logic [    StepW-1:0] last_step,
    input  logic [    Width-1:0] numerator,
    input  logic [    Width-1:0] divisor,
    output logic                 busy,
    output logic                 done,
    output logic [QuotientW-1:0] quotient
);

  logic [    StepW-1:0] step_q;
  logic [    Width-1:0] rest_q;
  logic [    Width-1:0] shifted_q;
  logic [QuotientW-2:0] bits_q;
  logic [    Width-1:0] rest_next;
  logic                 fits;

  // Try the divisor at the current bit
  assign rest_next = rest_q - shifted_q;
  assign fits = !rest_next[Width-1];
  assign done = busy && step_q == '0;
  assign quotient = {bits_q, fits};

  // Count the quotient bits down to zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      step_q <= '0;
    end else if (cancel) begin
      busy <= 1'b0;
    end else if (start) begin
      busy   <= 1'b1;
      step_q <= last_step;
    end else if (busy) begin
      if (step_q == '0) busy <= 1'b0;
      else step_q <= step_q - 1'b1;
    end
  end

  // Take one quotient bit per cycle; the divisor comes in shifted up by last_step
  always_ff @(posedge clk) begin
    if (start) begin
      rest_q <= numerator;
      shifted_q <= divisor;
      bits_q <= '0;
    end else if (busy) begin
      if (fits) rest_q <= rest_next;
      bits_q <= {bits_q[QuotientW-3:0], fits};
      shifted_q <= shifted_q >> 1;
    end
  end

endmodule
