// Asynchronous FIFO checker

`ifndef SYNTHESIS

// The side resets also gate the assertions through disable iff, which is not a flop
/* verilator lint_off SYNCASYNCNET */
module jbf_afifo_checker #(
    parameter int unsigned Depth = 8,
    parameter int unsigned OverflowW = 3,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned PtrW = AddrW + 1
) (
    input logic            wr_clk,
    input logic            wr_side_rst_n,
    input logic            wr_full,
    input logic            wr_accept,
    input logic            wr_overflow,
    input logic [PtrW-1:0] wr_ptr_bin_q,
    input logic [PtrW-1:0] wr_ptr_gray_q,
    input logic [PtrW-1:0] wr_rd_ptr_gray,
    input logic            rd_clk,
    input logic            rd_rst_n,
    input logic            rd_far_rst_n,
    input logic            rd_side_rst_n,
    input logic            rd_pop,
    input logic            rd_up,
    input logic            rd_valid,
    input logic [PtrW-1:0] rd_ptr_bin_q,
    input logic [PtrW-1:0] rd_ptr_gray_q,
    input logic [PtrW-1:0] rd_count,
    input logic            rd_overflow_q
);

  // Two spare bits tell a lapped count from a full one
  localparam int unsigned TallyW = OverflowW + 2;

  function automatic logic [PtrW-1:0] gray_to_bin(input logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = int'(PtrW) - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  logic [  PtrW-1:0] wr_seen_count;
  logic [  PtrW-1:0] wr_ptr_gray_prev_q;
  logic [  PtrW-1:0] rd_ptr_gray_prev_q;
  logic [  PtrW-1:0] wr_ptr_step;
  logic [  PtrW-1:0] rd_ptr_step;
  logic [  PtrW-1:0] true_count;
  logic [TallyW-1:0] wr_refused_q;
  logic [TallyW-1:0] rd_reported_q;
  logic [TallyW-1:0] unreported;
  logic              rd_far_rst_prev_q;

  // Keep the previous pointers and stretched reset
  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_ptr_gray_prev_q <= '0;
    end else begin
      wr_ptr_gray_prev_q <= wr_ptr_gray_q;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_ptr_gray_prev_q <= '0;
    end else begin
      rd_ptr_gray_prev_q <= rd_ptr_gray_q;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_far_rst_prev_q <= 1'b0;
    end else begin
      rd_far_rst_prev_q <= rd_far_rst_n;
    end
  end

  // Tally refused frames and their pulses
  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_refused_q <= '0;
    end else if (wr_overflow) begin
      wr_refused_q <= wr_refused_q + TallyW'(1);
    end
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_reported_q <= '0;
    end else if (rd_overflow_q) begin
      rd_reported_q <= rd_reported_q + TallyW'(1);
    end
  end

  assign unreported = wr_refused_q - rd_reported_q;

  assign wr_seen_count = wr_ptr_bin_q - gray_to_bin(wr_rd_ptr_gray);
  assign wr_ptr_step = wr_ptr_gray_q ^ wr_ptr_gray_prev_q;
  assign rd_ptr_step = rd_ptr_gray_q ^ rd_ptr_gray_prev_q;
  assign true_count = wr_ptr_bin_q - rd_ptr_bin_q;

  // Write side
  a_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) wr_full |-> !wr_accept);

  a_write_count_bounded :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) wr_seen_count <= PtrW'(Depth));

  a_write_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) $onehot0(wr_ptr_step));

  a_write_gray_matches :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n)
      wr_ptr_gray_q == (wr_ptr_bin_q ^ (wr_ptr_bin_q >> 1)));

  // Read side
  a_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) rd_pop |-> rd_valid);

  a_read_count_bounded :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) rd_count <= PtrW'(Depth));

  a_read_up_holds :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) rd_up |=> rd_up);

  a_read_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) $onehot0(rd_ptr_step));

  a_read_gray_matches :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n)
      rd_ptr_gray_q == (rd_ptr_bin_q ^ (rd_ptr_bin_q >> 1)));

  // Across both sides, the writer never overruns the reader. The core side
  // keeps its pointer and its tally for two core clock edges after a
  // front-end reset has cleared the write side, so the sides are compared
  // only while no front-end reset is on its way to the core side.
  a_no_overrun :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n || !wr_side_rst_n ||
      !rd_far_rst_n) true_count <= PtrW'(Depth));

  // Pulses never outrun the refused frames, and the count never laps
  a_overflow_counted :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n || !wr_side_rst_n ||
      !rd_far_rst_n) unreported < TallyW'((1 << OverflowW) - 1));

  // Front-end reset into the core side
  a_far_reset_taken :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !rd_far_rst_n |-> ##2 !rd_side_rst_n);

  a_far_reset_late :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_side_rst_n && rd_far_rst_prev_q |=> rd_side_rst_n);

endmodule

bind jbf_afifo jbf_afifo_checker #(
    .Depth(Depth),
    .OverflowW(OverflowW)
) u_checker (.*);

`endif
