// Frame FIFO proof harness

module jbf_formal_fifo #(
    parameter  int unsigned Depth = 16,
    localparam int unsigned Width = 2,
    localparam int unsigned PtrW  = $clog2(Depth) + 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic [Width-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_pop
);

  // Colors of the two tracked entries; every other entry is plain
  localparam logic [Width-1:0] ColorPlain = 2'd0;
  localparam logic [Width-1:0] ColorFirst = 2'd1;
  localparam logic [Width-1:0] ColorSecond = 2'd2;

  logic             rd_up;
  logic             rd_valid;
  logic [Width-1:0] rd_data;
  logic [ PtrW-1:0] rd_count;
  logic             rd_overflow_q;

  logic             wr_side_rst_n;
  logic             rd_side_rst_n;
  logic             wr_accept;
  logic             rd_take;

  logic [ PtrW-1:0] wr_count_q;
  logic             first_written_q;
  logic             second_written_q;
  logic [ PtrW-1:0] first_slot_q;
  logic [ PtrW-1:0] second_slot_q;
  logic [ PtrW-1:0] rd_count_q;
  logic             first_read_q;
  logic             second_read_q;

  jbf_afifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .wr_clk       (wr_clk),
      .wr_rst_n     (wr_rst_n),
      .wr_valid     (wr_valid),
      .wr_data      (wr_data),
      .rd_clk       (rd_clk),
      .rd_rst_n     (rd_rst_n),
      .rd_pop       (rd_pop),
      .rd_up        (rd_up),
      .rd_valid     (rd_valid),
      .rd_data      (rd_data),
      .rd_count     (rd_count),
      .rd_overflow_q(rd_overflow_q)
  );

  assign wr_side_rst_n = u_fifo.wr_side_rst_n;
  assign rd_side_rst_n = u_fifo.rd_side_rst_n;
  assign wr_accept = u_fifo.wr_accept;
  assign rd_take = rd_pop && rd_valid;

  // Hold both resets until each clock has ticked once
  logic wr_ticked_q = 1'b0;
  logic rd_ticked_q = 1'b0;

  always_ff @(posedge wr_clk) wr_ticked_q <= 1'b1;
  always_ff @(posedge rd_clk) rd_ticked_q <= 1'b1;

  always_comb begin
    if (!wr_ticked_q || !rd_ticked_q) assume (!wr_rst_n && !rd_rst_n);
  end

  // Color at most one entry first and one later entry second
  always_comb begin
    assume (wr_data != 2'd3);
    if (first_written_q) assume (wr_data != ColorFirst);
    if (second_written_q || !first_written_q) assume (wr_data != ColorSecond);
  end

  // Number the accepted writes since the last reset
  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_count_q       <= '0;
      first_written_q  <= 1'b0;
      second_written_q <= 1'b0;
      first_slot_q     <= '0;
      second_slot_q    <= '0;
    end else if (wr_accept) begin
      wr_count_q <= wr_count_q + PtrW'(1);
      if (wr_data == ColorFirst) begin
        first_written_q <= 1'b1;
        first_slot_q    <= wr_count_q;
      end
      if (wr_data == ColorSecond) begin
        second_written_q <= 1'b1;
        second_slot_q    <= wr_count_q;
      end
    end
  end

  // Number the reads since the last reset
  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_count_q    <= '0;
      first_read_q  <= 1'b0;
      second_read_q <= 1'b0;
    end else if (rd_take) begin
      rd_count_q <= rd_count_q + PtrW'(1);
      if (rd_data == ColorFirst) first_read_q <= 1'b1;
      if (rd_data == ColorSecond) second_read_q <= 1'b1;
    end
  end

  // Check each read against the write numbering
  always_ff @(posedge rd_clk) begin
    if (rd_side_rst_n && wr_side_rst_n) begin
      if (rd_take && rd_data == ColorFirst) begin
        a_first_once : assert (first_written_q && !first_read_q && rd_count_q == first_slot_q);
      end
      if (rd_take && rd_data == ColorSecond) begin
        a_second_once :
        assert (second_written_q && !second_read_q && first_read_q && rd_count_q == second_slot_q);
      end
      if (rd_take && first_written_q && !first_read_q && rd_count_q == first_slot_q) begin
        a_first_in_place : assert (rd_data == ColorFirst);
      end
      if (rd_take && second_written_q && !second_read_q && rd_count_q == second_slot_q) begin
        a_second_in_place : assert (rd_data == ColorSecond);
      end
      a_count_exact : assert (!rd_up || rd_count <= PtrW'(Depth));
      a_valid_count : assert (rd_valid == (rd_count != '0));
    end
  end

endmodule
