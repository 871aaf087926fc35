// Output stream assertions

`ifndef SYNTHESIS
// The reset is sampled by the assertions, which is not a second use as a flop reset
/* verilator lint_off SYNCASYNCNET */
module jbf_out_checker
  import jbf_pkg::*;
#(
    parameter int unsigned FifoCountW = $clog2(OutFifoDepth) + 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic      [ AxisDataW-1:0] axis_tdata,
    input logic                       axis_tvalid,
    input logic                       axis_tready,
    input logic                       axis_tlast,
    input logic      [ AxisUserW-1:0] axis_tuser,
    input logic                       fifo_write,
    input logic                       write_trailer,
    input logic                       fifo_load,
    input logic      [FifoCountW-1:0] fifo_occupancy_q,
    input logic      [FifoCountW-1:0] fifo_mem_count_q,
    input logic      [           1:0] head_state_q,
    input logic                       token_take,
    input logic      [           1:0] token_count_q,
    input logic                       token_consume,
    input out_kind_e                  token_head_kind,
    input logic                       token_head_wide,
    input logic      [           1:0] line_count_q,
    input logic                       line_head_wide,
    input logic                       line_push,
    input logic                       line_pop
);

  // Head states of jbf_out in which a packet is open
  localparam logic [1:0] StateOpen = 2'd1;
  localparam logic [1:0] StateTrailer = 2'd3;

  // Trailer fields
  localparam int unsigned SentCountW = 16;
  localparam int unsigned TrailerZeroLow = TrailerWide + 1;
  localparam int unsigned TrailerZeroHigh = 58;
  localparam int unsigned HeaderZero = HeaderWide + 1;

  // The packet on the stream: open after its header, its format and its sample beats so far
  logic packet_open_q;
  logic packet_wide_q;
  logic [SentCountW-1:0] packet_beats_q;
  logic axis_take;
  logic [SentCountW-1:0] trailer_count;

  // Check the trailer flag positions against the package
  initial begin
    assert (TrailerTruncated == 16 && TrailerAborted == 17 && TrailerLaneEvent == 18 &&
            TrailerOutOfWindow == 19 && TrailerSaturated == 20 && TrailerAcquired == 21 &&
            TrailerLagRange == 22 && TrailerClipped == 23 && TrailerWide == 24)
    else $error("trailer flag positions moved in jbf_pkg");
    assert (HeaderWide == 61)
    else $error("header flag position moved in jbf_pkg");
    assert (OutWideW == AxisDataW / 2 && 2 * IqW == AxisDataW / 2)
    else $error("sample formats do not fill a beat");
  end

  // Check the AXI4-Stream source rules
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_tvalid && !axis_tready |=> axis_tvalid && $stable(
      axis_tdata
  ) && $stable(
      axis_tuser
  ) && $stable(
      axis_tlast
  ))
  else $error("AXI4-Stream beat changed or withdrawn before transfer");

  a_axis_reset :
  assert property (@(posedge clk) !rst_n |-> !axis_tvalid)
  else $error("TVALID high in reset");

  a_axis_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_tvalid |-> axis_tlast == (axis_tuser == UserTrailer) && axis_tuser != 2'b11)
  else $error("TLAST or TUSER inconsistent");

  // Check the FIFO bounds
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_write |-> fifo_occupancy_q < FifoCountW'(OutFifoDepth))
  else $error("output FIFO overflow");

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_load |-> fifo_mem_count_q != '0)
  else $error("output FIFO underflow");

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_occupancy_q == fifo_mem_count_q + FifoCountW'(axis_tvalid))
  else $error("output FIFO occupancy out of step");

  // Check the trailer reservation
  a_reserve_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_write && !write_trailer |-> fifo_occupancy_q <= FifoCountW'(OutFifoDepth - 2))
  else $error("beat written into the trailer reservation");

  a_reserve_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_state_q == StateOpen || head_state_q == StateTrailer |->
      fifo_occupancy_q < FifoCountW'(OutFifoDepth))
  else $error("open packet without room for its trailer");

  // Check the token buffer and line queue
  a_token_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_take && !token_consume |-> token_count_q != 2'd2)
  else $error("post token queue overflow");

  a_line_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_push && !line_pop |-> line_count_q != 2'd2)
  else $error("more than two lines pending at the output");

  a_pop_needs_line :
  assert property (@(posedge clk) disable iff (!rst_n) line_pop |-> line_count_q != 2'd0);

  // Check that every sample of a line is in the format latched for the line at its fire. Both
  // units latch POST.WIDE at the same fire event, so a packet never mixes the formats.
  a_sample_format :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_consume && token_head_kind == OutSample && line_count_q != 2'd0 |->
      token_head_wide == line_head_wide)
  else $error("sample token format differs from the format latched for its line");

  // Follow the packets on the stream
  always_comb begin
    axis_take = axis_tvalid && axis_tready;
    trailer_count = axis_tdata[SentCountW-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open_q  <= 1'b0;
      packet_wide_q  <= 1'b0;
      packet_beats_q <= '0;
    end else if (axis_take) begin
      if (axis_tuser == UserHeader) begin
        packet_open_q  <= 1'b1;
        packet_wide_q  <= axis_tdata[HeaderWide];
        packet_beats_q <= '0;
      end else if (axis_tuser == UserTrailer) begin
        packet_open_q <= 1'b0;
      end else begin
        packet_beats_q <= packet_beats_q + SentCountW'(1);
      end
    end
  end

  a_packet_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_take |-> packet_open_q == (axis_tuser != UserHeader))
  else $error("header inside a packet, or sample or trailer beat outside one");

  a_header_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_take && axis_tuser == UserHeader |-> axis_tdata[AxisDataW-1:HeaderZero] == '0)
  else $error("header reserved bits not zero");

  a_trailer_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_take && axis_tuser == UserTrailer |->
      axis_tdata[31:TrailerZeroLow] == '0 && axis_tdata[AxisDataW-1:TrailerZeroHigh] == '0)
  else $error("trailer reserved bits not zero");

  // The trailer reports the header's format, and the samples sent fill the beats of that format
  a_trailer_format :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_take && axis_tuser == UserTrailer |-> axis_tdata[TrailerWide] == packet_wide_q)
  else $error("trailer format differs from the header format");

  a_trailer_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_take && axis_tuser == UserTrailer |->
      (packet_wide_q ? trailer_count : (trailer_count >> 1) + SentCountW'(trailer_count[0])) ==
      packet_beats_q)
  else $error("trailer sample count does not match the sample beats of the packet");

endmodule

bind jbf_out jbf_out_checker u_jbf_out_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .axis_tdata      (axis_tdata),
    .axis_tvalid     (axis_tvalid),
    .axis_tready     (axis_tready),
    .axis_tlast      (axis_tlast),
    .axis_tuser      (axis_tuser),
    .fifo_write      (fifo_write),
    .write_trailer   (write_trailer),
    .fifo_load       (fifo_load),
    .fifo_occupancy_q(fifo_occupancy_q),
    .fifo_mem_count_q(fifo_mem_count_q),
    .head_state_q    (head_state_q),
    .token_take      (token_take),
    .token_count_q   (token_count_q),
    .token_consume   (token_consume),
    .token_head_kind (token_head.kind),
    .token_head_wide (token_head.wide),
    .line_count_q    (line_count_q),
    .line_head_wide  (line_head.wide),
    .line_push       (line_push),
    .line_pop        (line_pop)
);
`endif
