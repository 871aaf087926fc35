// Pipelined integer square root

module jbf_sqrt
  import jbf_pkg::*;
#(
    parameter int unsigned SourceW = 2,
    parameter int unsigned OperandW = SqrtInW,
    localparam int unsigned RootW = OperandW / 2
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                generation,
    input  logic                in_valid,
    input  logic                in_generation,
    input  logic [SqrtTagW-1:0] in_tag,
    input  logic [OperandW-1:0] in_operand,
    input  logic [ SourceW-1:0] in_source,
    output logic                out_valid,
    output logic [SqrtTagW-1:0] out_tag,
    output logic [   RootW-1:0] out_root,
    output logic [     RootW:0] out_remainder,
    output logic [ SourceW-1:0] out_source
);

  localparam int unsigned Stages = RootW;

  typedef struct packed {
    logic valid;
    logic generation;
    logic [SqrtTagW-1:0] tag;
    logic [SourceW-1:0] source;
  } sqrt_ctrl_t;

  sqrt_ctrl_t ctrl_q[Stages+1];
  logic [OperandW-1:0] operand_q;

  // Accept a request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q[0] <= '0;
    end else begin
      ctrl_q[0].valid <= in_valid;
      ctrl_q[0].generation <= in_generation;
      ctrl_q[0].tag <= in_tag;
      ctrl_q[0].source <= in_source;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      operand_q <= in_operand;
    end
  end

  // Find one root bit per stage, most significant first. After stage j the
  // root has j + 1 bits and the remainder, at most twice the root, j + 2 bits,
  // and only the operand bits not yet used travel on.
  for (genvar j = 0; j < Stages; j++) begin : g_stage
    localparam int unsigned RestW = OperandW - 2 * j;
    localparam int unsigned PartialW = j + 3;

    logic [RestW-1:0] rest_in;
    logic [j:0] remainder_in;
    logic [j:0] root_in;
    logic [PartialW-1:0] partial;
    logic [PartialW-1:0] trial;
    logic [PartialW-1:0] difference;
    logic fits;
    logic [j+1:0] remainder_q;
    logic [j:0] root_q;

    if (j == 0) begin : g_first
      assign rest_in = operand_q;
      assign remainder_in = '0;
      assign root_in = '0;
    end else begin : g_next
      assign rest_in = g_stage[j-1].g_rest.rest_q;
      assign remainder_in = g_stage[j-1].remainder_q;
      assign root_in = {1'b0, g_stage[j-1].root_q};
    end

    assign partial = {remainder_in, rest_in[RestW-1-:2]};
    assign trial = {root_in, 2'b01};
    assign difference = partial - trial;
    assign fits = partial >= trial;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctrl_q[j+1] <= '0;
      end else begin
        ctrl_q[j+1] <= ctrl_q[j];
      end
    end

    always_ff @(posedge clk) begin
      if (ctrl_q[j].valid) begin
        remainder_q <= (j + 2)'(fits ? difference : partial);
        root_q <= (j + 1)'({root_in, fits});
      end
    end

    if (j < Stages - 1) begin : g_rest
      logic [RestW-3:0] rest_q;

      always_ff @(posedge clk) begin
        if (ctrl_q[j].valid) begin
          rest_q <= rest_in[RestW-3:0];
        end
      end
    end
  end

  // Drop results from before the last abort
  always_comb begin
    out_valid = ctrl_q[Stages].valid && (ctrl_q[Stages].generation == generation);
    out_tag = ctrl_q[Stages].tag;
    out_root = g_stage[Stages-1].root_q;
    out_remainder = (RootW + 1)'(g_stage[Stages-1].remainder_q);
    out_source = ctrl_q[Stages].source;
  end

endmodule
