// Asynchronous frame FIFO

module jbf_afifo #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 8,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned PtrW  = AddrW + 1
) (
    // Write side
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic [Width-1:0] wr_data,

    // Read side
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    input  logic             rd_pop,
    output logic             rd_up,
    output logic             rd_valid,
    output logic [Width-1:0] rd_data,
    output logic [ PtrW-1:0] rd_count,
    output logic             rd_overflow_q
);

  // Refused frames cross as a Gray count. The core side drains one per
  // cycle, so a clock at least as fast as the frame clock never lets the
  // count lap the core side's copy.
  localparam int unsigned OverflowW = 3;

  logic                 wr_side_rst_n;
  logic                 rd_side_rst_n;
  logic                 rd_far_rst_n;
  logic                 wr_far_up;
  logic                 wr_accept;
  logic                 wr_full;
  logic                 wr_overflow;
  logic [OverflowW-1:0] wr_overflow_bin_q;
  logic [OverflowW-1:0] wr_overflow_gray_q;
  logic [OverflowW-1:0] wr_overflow_bin_next;
  logic [     PtrW-1:0] wr_ptr_bin_q;
  logic [     PtrW-1:0] wr_ptr_gray_q;
  logic [     PtrW-1:0] wr_ptr_bin_next;
  logic [     PtrW-1:0] wr_rd_ptr_gray;
  logic [    Width-1:0] mem_q                [Depth];

  logic                 rd_pop_accept;
  logic [     PtrW-1:0] rd_ptr_bin_q;
  logic [     PtrW-1:0] rd_ptr_gray_q;
  logic [     PtrW-1:0] rd_ptr_bin_next;
  logic [     PtrW-1:0] rd_wr_ptr_gray;
  logic [     PtrW-1:0] rd_wr_ptr_bin;
  logic [OverflowW-1:0] rd_overflow_gray;
  logic [OverflowW-1:0] rd_overflow_bin;
  logic [OverflowW-1:0] rd_overflow_done_q;
  logic                 rd_overflow_pending;

  function automatic logic [PtrW-1:0] bin_to_gray(input logic [PtrW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PtrW-1:0] gray_to_bin(input logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = int'(PtrW) - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  function automatic logic [OverflowW-1:0] count_to_gray(input logic [OverflowW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [OverflowW-1:0] gray_to_count(input logic [OverflowW-1:0] gray);
    logic [OverflowW-1:0] bin;
    bin[OverflowW-1] = gray[OverflowW-1];
    for (int i = int'(OverflowW) - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Gray pointers wrap correctly only at a power of two
  if ((1 << AddrW) != Depth) begin : g_depth_check
    $error("jbf_afifo: Depth must be a power of two");
  end

  // Clear the write side at once on either reset. Every flop of the front-end
  // domain is cleared together, and a core reset holds the core in reset too.
  jbf_rst_sync u_wr_rst_sync (
      .clk       (wr_clk),
      .rst_n     (wr_rst_n & rd_rst_n),
      .rst_n_sync(wr_side_rst_n)
  );

  // Stretch a front-end reset of any width until the core clock has seen it
  jbf_rst_sync u_rd_far_rst_hold (
      .clk       (rd_clk),
      .rst_n     (wr_rst_n),
      .rst_n_sync(rd_far_rst_n)
  );

  // Enter and leave the core side's reset on core clock edges. The core side
  // feeds core logic that a front-end reset leaves running, so it must never
  // change between two core clock edges.
  jbf_sync u_rd_rst_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (rd_far_rst_n),
      .q    (rd_side_rst_n)
  );

  // Hear that the far side has left reset
  jbf_sync u_wr_up_sync (
      .clk  (wr_clk),
      .rst_n(wr_side_rst_n),
      .d    (rd_side_rst_n),
      .q    (wr_far_up)
  );

  jbf_sync u_rd_up_sync (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d    (wr_side_rst_n),
      .q    (rd_up)
  );

  // Bring each pointer across
  jbf_sync #(
      .Width(PtrW)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_side_rst_n),
      .d    (rd_ptr_gray_q),
      .q    (wr_rd_ptr_gray)
  );

  jbf_sync #(
      .Width(PtrW)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d    (wr_ptr_gray_q),
      .q    (rd_wr_ptr_gray)
  );

  // Write side
  assign wr_full = wr_ptr_gray_q == {~wr_rd_ptr_gray[PtrW-1-:2], wr_rd_ptr_gray[PtrW-3:0]};
  assign wr_accept = wr_valid && wr_far_up && !wr_full;
  assign wr_overflow = wr_valid && wr_far_up && wr_full;
  assign wr_ptr_bin_next = wr_ptr_bin_q + PtrW'(1);

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_ptr_bin_q  <= '0;
      wr_ptr_gray_q <= '0;
    end else if (wr_accept) begin
      wr_ptr_bin_q  <= wr_ptr_bin_next;
      wr_ptr_gray_q <= bin_to_gray(wr_ptr_bin_next);
    end
  end

  // Count refused frames
  assign wr_overflow_bin_next = wr_overflow_bin_q + OverflowW'(1);

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_overflow_bin_q  <= '0;
      wr_overflow_gray_q <= '0;
    end else if (wr_overflow) begin
      wr_overflow_bin_q  <= wr_overflow_bin_next;
      wr_overflow_gray_q <= count_to_gray(wr_overflow_bin_next);
    end
  end

  // Store the entry
  always_ff @(posedge wr_clk) begin
    if (wr_accept) begin
      mem_q[wr_ptr_bin_q[AddrW-1:0]] <= wr_data;
    end
  end

  // Read side
  assign rd_wr_ptr_bin = gray_to_bin(rd_wr_ptr_gray);
  assign rd_valid = rd_up && (rd_ptr_gray_q != rd_wr_ptr_gray);
  assign rd_count = rd_up ? rd_wr_ptr_bin - rd_ptr_bin_q : '0;
  assign rd_data = mem_q[rd_ptr_bin_q[AddrW-1:0]];
  assign rd_pop_accept = rd_pop && rd_valid;
  assign rd_ptr_bin_next = rd_ptr_bin_q + PtrW'(1);

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_ptr_bin_q  <= '0;
      rd_ptr_gray_q <= '0;
    end else if (rd_pop_accept) begin
      rd_ptr_bin_q  <= rd_ptr_bin_next;
      rd_ptr_gray_q <= bin_to_gray(rd_ptr_bin_next);
    end
  end

  // Bring the refused-frame count across
  jbf_sync #(
      .Width(OverflowW)
  ) u_overflow_sync (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d    (wr_overflow_gray_q),
      .q    (rd_overflow_gray)
  );

  // Pulse once for every refused frame, one per cycle
  assign rd_overflow_bin = gray_to_count(rd_overflow_gray);
  assign rd_overflow_pending = rd_overflow_bin != rd_overflow_done_q;

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_overflow_done_q <= '0;
    end else if (rd_overflow_pending) begin
      rd_overflow_done_q <= rd_overflow_done_q + OverflowW'(1);
    end
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_overflow_q <= 1'b0;
    end else begin
      rd_overflow_q <= rd_overflow_pending;
    end
  end

endmodule
