// Read-lag sweep wrapper

// The sweep runs on the model alone, so this top only gives the build a module.
module tb_lag (
    input  logic clk,
    output logic alive
);

  assign alive = clk;

endmodule
