// Frame FIFO read-side abstraction

// This module replaces rtl/jbf_afifo.sv in the core-domain proofs. It is a
// queue in the read clock that holds only the frame index and the two-bit
// color that the harness places in sample 0 as {color, 4'b0, index}, so every
// other data bit reads back as zero. A frame enters in any cycle in which
// wr_valid is high and the queue is up, and the queue comes up in a cycle of
// its own choosing (wr_clk high) after both resets have ended. A core reset
// empties the queue at once. A front-end reset of any width stops new frames
// at once and empties the queue at the second read clock edge after it, so
// the entries before it can still be read until then. The queue is cut to
// Capacity entries to keep the proof small, because the lane only compares
// the count with one and with full.
module jbf_afifo #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 8,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned PtrW  = AddrW + 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic [Width-1:0] wr_data,

    input  logic             rd_clk,
    input  logic             rd_rst_n,
    input  logic             rd_pop,
    output logic             rd_up,
    output logic             rd_valid,
    output logic [Width-1:0] rd_data,
    output logic [ PtrW-1:0] rd_count,
    output logic             rd_overflow_q
);

  localparam int unsigned IndexW = 8;
  localparam int unsigned ColorW = 2;
  localparam int unsigned ColorLsb = 12;
  localparam int unsigned Capacity = (Depth < 4) ? Depth : 4;
  localparam int unsigned SlotW = $clog2(Capacity);
  localparam int unsigned CapW = SlotW + 1;

  typedef struct packed {
    logic [IndexW-1:0] index;
    logic [ColorW-1:0] color;
  } entry_t;

  logic              flush_n;
  logic   [     1:0] far_hold_q;
  logic   [     1:0] far_taken_q;
  logic              up_q;
  logic   [CapW-1:0] wr_ptr_q;
  logic   [CapW-1:0] rd_ptr_q;
  logic   [CapW-1:0] count;
  logic              full;
  logic              wr_accept;
  logic              wr_drop;
  logic              rd_take;
  entry_t            mem_q       [Capacity];
  entry_t            head;

  // Stretch a front-end reset and take it on the second read clock edge
  always_ff @(posedge rd_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      far_hold_q <= '0;
    end else begin
      far_hold_q <= {far_hold_q[0], 1'b1};
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      far_taken_q <= '0;
    end else begin
      far_taken_q <= {far_taken_q[0], far_hold_q[1]};
    end
  end

  assign flush_n = far_taken_q[1];
  assign count = wr_ptr_q - rd_ptr_q;
  assign full = count == CapW'(Capacity);
  assign wr_accept = wr_valid && up_q && far_hold_q[1] && !full;
  assign wr_drop = wr_valid && up_q && far_hold_q[1] && full;
  assign rd_take = rd_pop && rd_valid;

  // Come up after the reset, at a time the solver picks
  always_ff @(posedge rd_clk or negedge flush_n) begin
    if (!flush_n) begin
      up_q <= 1'b0;
    end else if (wr_clk) begin
      up_q <= 1'b1;
    end
  end

  // Move the pointers and flag a frame that finds the queue full
  always_ff @(posedge rd_clk or negedge flush_n) begin
    if (!flush_n) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      rd_overflow_q <= 1'b0;
    end else begin
      if (wr_accept) wr_ptr_q <= wr_ptr_q + CapW'(1);
      if (rd_take) rd_ptr_q <= rd_ptr_q + CapW'(1);
      rd_overflow_q <= wr_drop;
    end
  end

  // Keep the narrowed entry
  always_ff @(posedge rd_clk) begin
    if (wr_accept) begin
      mem_q[wr_ptr_q[SlotW-1:0]] <= '{
          index: wr_data[Width-1-:IndexW],
          color: wr_data[ColorLsb+:ColorW]
      };
    end
  end

  assign head = mem_q[rd_ptr_q[SlotW-1:0]];

  always_comb begin
    rd_data = '0;
    rd_data[Width-1-:IndexW] = head.index;
    rd_data[ColorLsb+:ColorW] = head.color;
    rd_data[IndexW-1:0] = head.index;
  end

  assign rd_up = up_q;
  assign rd_valid = up_q && (count != '0);
  assign rd_count = up_q ? PtrW'(count) : '0;

endmodule
