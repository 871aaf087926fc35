// Square-root and sine-cosine unit test wrapper

module tb_sqrt
  import jbf_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       generation,
    input  logic                       req_valid,
    input  logic                       req_generation,
    input  logic        [SqrtTagW-1:0] req_tag,
    input  logic        [ SqrtInW-1:0] req_operand,
    input  logic        [         1:0] req_source,
    output logic                       rsp_valid,
    output logic        [SqrtTagW-1:0] rsp_tag,
    output logic        [SqrtOutW-1:0] rsp_root,
    output logic        [  SqrtOutW:0] rsp_remainder,
    output logic        [         1:0] rsp_source,
    input  logic                       angle_valid,
    input  logic signed [        15:0] angle,
    output logic                       trig_valid,
    output logic signed [        26:0] trig_sin,
    output logic signed [        26:0] trig_cos
);

  jbf_sqrt #(
      .SourceW(2)
  ) u_sqrt (
      .clk          (clk),
      .rst_n        (rst_n),
      .generation   (generation),
      .in_valid     (req_valid),
      .in_generation(req_generation),
      .in_tag       (req_tag),
      .in_operand   (req_operand),
      .in_source    (req_source),
      .out_valid    (rsp_valid),
      .out_tag      (rsp_tag),
      .out_root     (rsp_root),
      .out_remainder(rsp_remainder),
      .out_source   (rsp_source)
  );

  jbf_sincos u_sincos (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (angle_valid),
      .in_angle (angle),
      .out_valid(trig_valid),
      .out_sin  (trig_sin),
      .out_cos  (trig_cos)
  );

endmodule
