// Shared multipliers and square-root unit of the geometry unit

module jbf_delay_share
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
#(
    parameter int unsigned PairTagW = BeamW + LaneW + ChannelW
) (
    input logic clk,
    input logic rst_n,
    input logic active_q,
    input logic generation,

    // Multiplier users
    input  logic                       setup_mult_valid,
    input  logic signed [   MultW-1:0] setup_mult_x_a,
    input  logic signed [   MultW-1:0] setup_mult_x_b,
    input  logic signed [   MultW-1:0] setup_mult_z_a,
    input  logic signed [   MultW-1:0] setup_mult_z_b,
    input  logic                       load_mult_valid,
    input  logic signed [   MultW-1:0] load_mult_x_a,
    input  logic signed [   MultW-1:0] load_mult_z_a,
    input  logic                       beam_mult_valid,
    input  logic signed [   MultW-1:0] beam_mult_x_a,
    input  logic signed [   MultW-1:0] beam_mult_x_b,
    input  logic signed [   MultW-1:0] beam_mult_z_a,
    input  logic signed [   MultW-1:0] beam_mult_z_b,
    output logic                       product_valid,
    output logic                       product_valid_z,
    output logic signed [ProductW-1:0] product_x,
    output logic signed [ProductW-1:0] product_z,

    // Square-root requesters
    input  logic                          beam_sqrt_valid,
    input  logic      [        BeamW-1:0] beam_sqrt_beam,
    input  logic      [   TxOperandW-1:0] beam_sqrt_operand,
    input  logic                          load_sqrt_valid,
    input  logic      [     SqrtTagW-1:0] load_sqrt_tag,
    input  logic      [      SqrtInW-1:0] load_sqrt_operand,
    input  logic                          bound_root_request,
    input  logic      [    BoundTagW-1:0] bound_root_tag,
    input  logic      [BoundOperandW-1:0] bound_root_operand,
    output logic                          bound_root_taken,
    // The generation of a transmit request is replaced by the current one
    /* verilator lint_off UNUSEDSIGNAL */
    input  sqrt_req_t                     tx_delay_sqrt_req_q,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          delay_tx_sqrt_ready,
    output sqrt_rsp_t                     delay_tx_sqrt_rsp_q,

    // Results, one register after the unit
    output logic                  root_valid_q,
    output logic [     BeamW-1:0] root_beam_q,
    output logic [   TxRootW-1:0] root_q,
    output logic                  root_up_q,
    output logic [     TxRootW:0] root_remainder_q,
    output logic                  range_valid_q,
    output logic [  PairTagW-1:0] range_tag_q,
    output logic [    RangeW-1:0] range_root_q,
    output logic [RemainderW-1:0] range_remainder_q,
    output logic                  bound_root_valid_q,
    output logic [ BoundTagW-1:0] bound_tag_q
);

  logic mult_valid;
  logic signed [MultW-1:0] mult_x_a;
  logic signed [MultW-1:0] mult_x_b;
  logic signed [MultW-1:0] mult_z_a;
  logic signed [MultW-1:0] mult_z_b;

  logic sqrt_valid;
  logic [SqrtTagW-1:0] sqrt_tag;
  logic [TxOperandW-1:0] sqrt_operand;
  logic [1:0] sqrt_source;
  logic sqrt_rsp_valid;
  logic [SqrtTagW-1:0] sqrt_rsp_tag;
  logic [TxRootW-1:0] sqrt_root;
  logic [TxRootW:0] sqrt_remainder;
  logic [1:0] sqrt_rsp_source;
  logic tx_rsp_valid_q;
  logic [SqrtTagW-1:0] tx_rsp_tag_q;
  logic [SqrtOutW-1:0] tx_rsp_root_q;

  // Share the multipliers; the setup, the loads and the beams never overlap
  always_comb begin
    mult_valid = setup_mult_valid || load_mult_valid || beam_mult_valid;
    if (setup_mult_valid) begin
      mult_x_a = setup_mult_x_a;
      mult_x_b = setup_mult_x_b;
      mult_z_a = setup_mult_z_a;
      mult_z_b = setup_mult_z_b;
    end else if (load_mult_valid) begin
      mult_x_a = load_mult_x_a;
      mult_x_b = load_mult_x_a;
      mult_z_a = load_mult_z_a;
      mult_z_b = load_mult_z_a;
    end else begin
      mult_x_a = beam_mult_x_a;
      mult_x_b = beam_mult_x_b;
      mult_z_a = beam_mult_z_a;
      mult_z_b = beam_mult_z_b;
    end
  end

  jbf_delay_mult #(
      .InW(MultW)
  ) u_mult_x (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (mult_valid),
      .in_a       (mult_x_a),
      .in_b       (mult_x_b),
      .out_valid  (product_valid),
      .out_product(product_x)
  );

  jbf_delay_mult #(
      .InW(MultW)
  ) u_mult_z (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (mult_valid),
      .in_a       (mult_z_a),
      .in_b       (mult_z_b),
      .out_valid  (product_valid_z),
      .out_product(product_z)
  );

  // Beam requests first, then line-start loads, the read-lag bound and transmit requests
  assign delay_tx_sqrt_ready = !beam_sqrt_valid && !load_sqrt_valid && !bound_root_request;
  assign bound_root_taken = !beam_sqrt_valid && !load_sqrt_valid;

  // The unit is as wide as the transmit distance of the beams needs
  always_comb begin
    if (beam_sqrt_valid) begin
      sqrt_valid = 1'b1;
      sqrt_tag = SqrtTagW'(beam_sqrt_beam);
      sqrt_operand = beam_sqrt_operand;
      sqrt_source = SourceBeam;
    end else if (load_sqrt_valid) begin
      sqrt_valid = 1'b1;
      sqrt_tag = load_sqrt_tag;
      sqrt_operand = TxOperandW'(load_sqrt_operand);
      sqrt_source = SourceLoad;
    end else if (bound_root_request) begin
      sqrt_valid = 1'b1;
      sqrt_tag = SqrtTagW'(bound_root_tag);
      sqrt_operand = TxOperandW'(bound_root_operand);
      sqrt_source = SourceBound;
    end else begin
      sqrt_valid = tx_delay_sqrt_req_q.valid;
      sqrt_tag = tx_delay_sqrt_req_q.tag;
      sqrt_operand = TxOperandW'(tx_delay_sqrt_req_q.operand);
      sqrt_source = SourceTx;
    end
  end

  jbf_sqrt #(
      .SourceW (2),
      .OperandW(TxOperandW)
  ) u_sqrt (
      .clk          (clk),
      .rst_n        (rst_n),
      .generation   (generation),
      .in_valid     (sqrt_valid),
      .in_generation(generation),
      .in_tag       (sqrt_tag),
      .in_operand   (sqrt_operand),
      .in_source    (sqrt_source),
      .out_valid    (sqrt_rsp_valid),
      .out_tag      (sqrt_rsp_tag),
      .out_root     (sqrt_root),
      .out_remainder(sqrt_remainder),
      .out_source   (sqrt_rsp_source)
  );

  // Route each result to its requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid_q   <= 1'b0;
      range_valid_q  <= 1'b0;
      tx_rsp_valid_q <= 1'b0;
    end else begin
      root_valid_q   <= sqrt_rsp_valid && sqrt_rsp_source == SourceBeam && active_q;
      range_valid_q  <= sqrt_rsp_valid && sqrt_rsp_source == SourceLoad && active_q;
      tx_rsp_valid_q <= sqrt_rsp_valid && sqrt_rsp_source == SourceTx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_root_valid_q <= 1'b0;
    end else begin
      bound_root_valid_q <= sqrt_rsp_valid && sqrt_rsp_source == SourceBound && active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sqrt_rsp_valid) begin
      root_beam_q <= sqrt_rsp_tag[BeamW-1:0];
      bound_tag_q <= sqrt_rsp_tag[BoundTagW-1:0];
      root_q <= sqrt_root;
      root_up_q <= sqrt_remainder > {1'b0, sqrt_root};
      root_remainder_q <= sqrt_remainder;
      range_tag_q <= sqrt_rsp_tag[PairTagW-1:0];
      range_root_q <= sqrt_root[RangeW-1:0];
      range_remainder_q <= sqrt_remainder[RemainderW-1:0];
      tx_rsp_tag_q <= sqrt_rsp_tag;
      tx_rsp_root_q <= SqrtOutW'(sqrt_root);
    end
  end

  assign delay_tx_sqrt_rsp_q.valid = tx_rsp_valid_q;
  assign delay_tx_sqrt_rsp_q.tag   = tx_rsp_tag_q;
  assign delay_tx_sqrt_rsp_q.root  = tx_rsp_root_q;

endmodule
