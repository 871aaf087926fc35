// Pipelined integer square root

module jbf_sqrt
  import jbf_pkg::*;
#(
    parameter int unsigned SourceW = 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    generation,
    input  sqrt_req_t               in_req,
    input  logic      [SourceW-1:0] in_source,
    output sqrt_rsp_t               out_rsp,
    output logic      [ SqrtOutW:0] out_remainder,
    output logic      [SourceW-1:0] out_source
);

  localparam int unsigned Stages = SqrtOutW;
  localparam int unsigned RemainderW = SqrtOutW + 3;

  typedef struct packed {
    logic valid;
    logic generation;
    logic [SqrtTagW-1:0] tag;
    logic [SourceW-1:0] source;
  } sqrt_ctrl_t;

  sqrt_ctrl_t ctrl_q[Stages+1];
  logic [SqrtInW-1:0] operand_q[Stages+1];
  logic [RemainderW-1:0] remainder_q[Stages+1];
  logic [SqrtOutW-1:0] root_q[Stages+1];

  // Accept a request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q[0] <= '0;
    end else begin
      ctrl_q[0].valid <= in_req.valid;
      ctrl_q[0].generation <= in_req.generation;
      ctrl_q[0].tag <= in_req.tag;
      ctrl_q[0].source <= in_source;
    end
  end

  always_ff @(posedge clk) begin
    if (in_req.valid) begin
      operand_q[0] <= in_req.operand;
      remainder_q[0] <= '0;
      root_q[0] <= '0;
    end
  end

  // Find one root bit per stage, most significant first
  for (genvar j = 0; j < Stages; j++) begin : g_stage
    logic [RemainderW-1:0] partial;
    logic [RemainderW-1:0] trial;
    logic [RemainderW-1:0] difference;
    logic fits;

    assign partial = {remainder_q[j][RemainderW-3:0], operand_q[j][SqrtInW-1-:2]};
    assign trial = RemainderW'({root_q[j], 2'b01});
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
        operand_q[j+1] <= operand_q[j] << 2;
        remainder_q[j+1] <= fits ? difference : partial;
        root_q[j+1] <= {root_q[j][SqrtOutW-2:0], fits};
      end
    end
  end

  // Drop results from before the last abort
  always_comb begin
    out_rsp.valid = ctrl_q[Stages].valid && (ctrl_q[Stages].generation == generation);
    out_rsp.tag = ctrl_q[Stages].tag;
    out_rsp.root = root_q[Stages];
    out_remainder = remainder_q[Stages][SqrtOutW:0];
    out_source = ctrl_q[Stages].source;
  end

endmodule
