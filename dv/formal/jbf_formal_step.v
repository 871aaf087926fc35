// Solver step register

// Yosys reads this file with read_verilog -formal, because read_slang has no
// global clock and takes no parameters from a module it did not read. The
// register takes d on every solver step, so q is the value of d one step
// earlier whatever the design clocks do. It starts at zero.
module jbf_formal_step (
    input  wire d,
    output reg  q
);

  initial q = 1'b0;

  always @($global_clock) q <= d;

endmodule
