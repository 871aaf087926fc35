// Output stream assertions

`ifndef SYNTHESIS
// The reset is sampled by the assertions, which is not a second use as a flop reset
/* verilator lint_off SYNCASYNCNET */
module jbf_out_checker
  import jbf_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [AxisDataW-1:0] axis_tdata,
    input logic                 axis_tvalid,
    input logic                 axis_tready,
    input logic                 axis_tlast,
    input logic [AxisUserW-1:0] axis_tuser,
    input logic                 fifo_write,
    input logic                 write_trailer,
    input logic                 fifo_load,
    input logic [          5:0] fifo_occupancy_q,
    input logic [          5:0] fifo_mem_count_q,
    input logic [          1:0] head_state_q,
    input logic                 token_take,
    input logic [          1:0] token_count_q,
    input logic                 token_consume,
    input logic [          1:0] line_count_q,
    input logic                 line_push,
    input logic                 line_pop
);

  // Head states of jbf_out in which a packet is open
  localparam logic [1:0] StateOpen = 2'd1;
  localparam logic [1:0] StateTrailer = 2'd3;

  // Check the trailer flag positions against the package
  initial begin
    assert (TrailerTruncated == 16 && TrailerAborted == 17 && TrailerLaneEvent == 18 &&
            TrailerOutOfWindow == 19 && TrailerSaturated == 20 && TrailerAcquired == 21)
    else $error("trailer flag positions moved in jbf_pkg");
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
    fifo_write |-> fifo_occupancy_q < 6'(OutFifoDepth))
  else $error("output FIFO overflow");

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_load |-> fifo_mem_count_q != '0)
  else $error("output FIFO underflow");

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_occupancy_q == fifo_mem_count_q + 6'(axis_tvalid))
  else $error("output FIFO occupancy out of step");

  // Check the trailer reservation
  a_reserve_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_write && !write_trailer |-> fifo_occupancy_q <= 6'(OutFifoDepth - 2))
  else $error("beat written into the trailer reservation");

  a_reserve_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_state_q == StateOpen || head_state_q == StateTrailer |->
      fifo_occupancy_q < 6'(OutFifoDepth))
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
    .line_count_q    (line_count_q),
    .line_push       (line_push),
    .line_pop        (line_pop)
);
`endif
