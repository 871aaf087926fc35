// Line setup checker

`ifndef SYNTHESIS

// The reset is sampled by the assertions, which is not a second use as a flop reset.
/* verilator lint_off SYNCASYNCNET */
module jbf_delay_setup_checker
  import jbf_pkg::*;
#(
    parameter int unsigned ErrorW = 18,
    parameter int unsigned ErrorSumW = 46,
    parameter int unsigned CorrectFracW = 42,
    parameter int unsigned ProductCountW = 5,
    parameter int unsigned CrossProducts = 14
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            curved,
    input logic                            project_step,
    input logic                            correct_sum_step,
    input logic                            correct_frac_step,
    input logic        [ProductCountW-1:0] product_count_q,
    input logic signed [       ErrorW-1:0] error_x_q        [NumBeams],
    input logic signed [       ErrorW-1:0] error_z_q        [NumBeams],
    input logic signed [    ErrorSumW-1:0] correct_sum_q    [NumBeams]
);

  // 1.5 fine units, above sqrt(2) times the largest error difference and the carried bits
  localparam logic signed [ErrorSumW-1:0] CorrectLimit = ErrorSumW'(3) <<< (CorrectFracW - 1);

  // The error products have all landed, and no cross product yet, when the sum takes them
  a_error_products_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      correct_sum_step |-> product_count_q == ProductCountW'(CrossProducts));

  for (genvar b = 0; b < NumBeams; b++) begin : g_beam
    // Origins of linear and phased arrays are whole fine units
    a_error_whole_units :
    assert property (@(posedge clk) disable iff (!rst_n)
        project_step && !curved |-> error_x_q[b] == '0 && error_z_q[b] == '0);

    a_correction_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        correct_frac_step |-> correct_sum_q[b] < CorrectLimit && correct_sum_q[b] > -CorrectLimit);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind jbf_delay_setup jbf_delay_setup_checker #(
    .ErrorW       (ErrorW),
    .ErrorSumW    (ErrorSumW),
    .CorrectFracW (CorrectFracW),
    .ProductCountW(ProductCountW),
    .CrossProducts(CrossProducts)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .curved           (is_curved),
    .project_step     (phase_q == PhaseProject),
    .correct_sum_step (phase_q == PhaseCross && count_q == CorrectSum),
    .correct_frac_step(phase_q == PhaseCross && count_q == CorrectFrac),
    .product_count_q  (product_count_q),
    .error_x_q        (error_x_q),
    .error_z_q        (error_z_q),
    .correct_sum_q    (correct_sum_q)
);

`endif
