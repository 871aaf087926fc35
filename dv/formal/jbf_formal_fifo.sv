// Frame FIFO proof harness

module jbf_formal_fifo #(
    parameter  int unsigned Depth         = 16,
    // Check the overflow count, with the read clock at least as fast as the write clock
    parameter  bit          CheckOverflow = 1'b0,
    localparam int unsigned Width         = 2,
    localparam int unsigned PtrW          = $clog2(Depth) + 1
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

  // Find the clock edges of each solver step
  logic wr_clk_low_was;
  logic rd_clk_low_was;
  logic wr_rise;
  logic rd_rise;

  jbf_formal_step u_wr_clk_low_was (
      .d(!wr_clk),
      .q(wr_clk_low_was)
  );

  jbf_formal_step u_rd_clk_low_was (
      .d(!rd_clk),
      .q(rd_clk_low_was)
  );

  assign wr_rise = wr_clk && wr_clk_low_was;
  assign rd_rise = rd_clk && rd_clk_low_was;

  // Hold the clocks to their clock relation, with the frame clock never
  // faster than the core clock. Every frame clock period holds a core clock
  // edge, which may coincide with the frame clock edge that opens the period
  // but not with the one that closes it.
  logic rd_owed_q;
  logic rd_owed;

  assign rd_owed = wr_rise ? !rd_rise : (rd_owed_q && !rd_rise);

  jbf_formal_step u_rd_owed (
      .d(rd_owed),
      .q(rd_owed_q)
  );

  always_comb begin
    if (wr_rise) assume (!rd_owed_q);
  end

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

  // Number the accepted writes since the core side's last reset. The core
  // side may still read older entries for two core clock edges after a
  // front-end reset, so their numbers must outlast the write side's reset.
  always_ff @(posedge wr_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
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
    if (rd_side_rst_n) begin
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

  // Take a front-end reset into the core side on core clock edges
  logic rd_side_was;
  logic far_low_q;
  logic far_low;
  logic far_low_before_q;
  logic far_low_before;

  jbf_formal_step u_rd_side_was (
      .d(rd_side_rst_n),
      .q(rd_side_was)
  );

  // Note whether the front-end reset was low since the last core clock edge
  // and in the core clock period before it. A reset released on the edge
  // itself still counts, because the flops keep their reset value then.
  logic wr_rst_low_was;

  jbf_formal_step u_wr_rst_low_was (
      .d(!wr_rst_n),
      .q(wr_rst_low_was)
  );

  assign far_low = rd_rise ? (!wr_rst_n || wr_rst_low_was) : (far_low_q || !wr_rst_n);
  assign far_low_before = rd_rise ? far_low_q : far_low_before_q;

  jbf_formal_step u_far_low (
      .d(far_low),
      .q(far_low_q)
  );

  jbf_formal_step u_far_low_before (
      .d(far_low_before),
      .q(far_low_before_q)
  );

  always_comb begin
    a_core_reset_on_edge : assert (rd_side_rst_n == rd_side_was || rd_rise || !rd_rst_n);
    if (rd_rise && far_low_before_q) begin
      a_far_reset_taken : assert (!rd_side_rst_n);
    end
    if (rd_rise && rd_rst_n && rd_side_was && !far_low_before_q) begin
      a_far_reset_late : assert (rd_side_rst_n);
    end
    a_write_waits : assert (!(wr_accept && (far_low || far_low_before)));
  end

  // Lemmas that make the properties inductive at any depth

  localparam int unsigned AddrW = $clog2(Depth);

  function automatic logic [PtrW-1:0] gray_to_bin(input logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = int'(PtrW) - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] rd_seen_meta;
  logic [PtrW-1:0] rd_seen;
  logic [PtrW-1:0] wr_seen_meta;
  logic [PtrW-1:0] wr_seen;
  logic [PtrW-1:0] fill;
  logic [PtrW-1:0] first_ahead;
  logic [PtrW-1:0] second_ahead;
  logic            first_live;
  logic            second_live;
  logic            far_window;
  logic            far_first;

  assign wr_ptr = u_fifo.wr_ptr_bin_q;
  assign rd_ptr = u_fifo.rd_ptr_bin_q;
  assign rd_seen_meta = gray_to_bin(u_fifo.u_wr_ptr_sync.meta_q);
  assign rd_seen = gray_to_bin(u_fifo.rd_wr_ptr_gray);
  assign wr_seen_meta = gray_to_bin(u_fifo.u_rd_ptr_sync.meta_q);
  assign wr_seen = gray_to_bin(u_fifo.wr_rd_ptr_gray);
  assign fill = wr_count_q - rd_ptr;
  assign first_ahead = first_slot_q - rd_ptr;
  assign second_ahead = second_slot_q - rd_ptr;
  assign first_live = first_written_q && !first_read_q;
  assign second_live = second_written_q && !second_read_q;

  // Core side still running after a front-end reset, before or after its first edge
  assign far_window = rd_side_rst_n && !u_fifo.rd_far_rst_n;
  assign far_first = far_window && u_fifo.u_rd_rst_sync.meta_q;

  always_comb begin
    // Pointers and their Gray copies agree
    l_gray :
    assert (u_fifo.wr_ptr_gray_q == (wr_ptr ^ (wr_ptr >> 1)) &&
        u_fifo.rd_ptr_gray_q == (rd_ptr ^ (rd_ptr >> 1)));

    // Each synchronizer passes a rising level through its first stage
    l_sync_order :
    assert ((!wr_side_rst_n || u_fifo.u_wr_rst_sync.meta_q) &&
        (!u_fifo.rd_far_rst_n || u_fifo.u_rd_far_rst_hold.meta_q) &&
        (!rd_side_rst_n || u_fifo.u_rd_rst_sync.meta_q || far_window) &&
        (!u_fifo.wr_far_up || u_fifo.u_wr_up_sync.meta_q) &&
        (!rd_up || u_fifo.u_rd_up_sync.meta_q || (far_window && !far_first)));

    // Tie the stretcher and the core side's first stage to the front-end
    // reset of the last two core clock periods
    l_far_low :
    assert ((u_fifo.u_rd_far_rst_hold.meta_q || far_low) &&
        (u_fifo.rd_far_rst_n || !u_fifo.u_rd_far_rst_hold.meta_q || far_low_before) &&
        (!far_low || (!u_fifo.rd_far_rst_n && !u_fifo.u_rd_far_rst_hold.meta_q)) &&
        (!far_low_before || !u_fifo.u_rd_rst_sync.meta_q) && (!far_first || far_low) &&
        (!far_window || far_first || far_low_before));

    // Until the core side has taken a front-end reset, the write side stays
    // in reset or at most waits to hear the core side
    l_far_write :
    assert (!(far_low || far_low_before) || (wr_ptr == '0 && !u_fifo.u_wr_up_sync.meta_q &&
        !u_fifo.wr_far_up && u_fifo.u_rd_ptr_sync.meta_q == '0 && u_fifo.wr_rd_ptr_gray == '0));
    l_far_write_reset :
    assert ((!far_low || (!wr_side_rst_n && (!u_fifo.u_wr_rst_sync.meta_q || rd_owed))) &&
        (!far_low_before || !wr_side_rst_n || rd_owed));
    l_far_read :
    assert (!far_window || far_first ||
        (u_fifo.u_wr_ptr_sync.meta_q == '0 && !u_fifo.u_rd_up_sync.meta_q));

    // Each side is up only while the other has left reset
    l_up :
    assert ((!u_fifo.u_wr_up_sync.meta_q || rd_side_rst_n) &&
        (!u_fifo.wr_far_up || rd_side_rst_n) &&
        (!u_fifo.u_rd_up_sync.meta_q || wr_side_rst_n || far_first) &&
        (!rd_up || wr_side_rst_n || far_window));

    // Nothing is written while the core side is in reset, and nothing is
    // read while the write side is, unless it was read before
    l_reset :
    assert ((rd_side_rst_n || (wr_ptr == '0 && wr_count_q == '0)) &&
        (wr_side_rst_n || rd_ptr == '0 || far_window));

    // The harness numbering follows the pointers
    l_numbering : assert ((far_window || wr_count_q == wr_ptr) && rd_count_q == rd_ptr);

    // Synchronized copies lie between the read and the write pointer, in order
    l_fill : assert (fill <= PtrW'(Depth));
    l_rd_copies :
    assert ((rd_seen - rd_ptr) <= fill && (far_window && !far_first ||
        ((rd_seen - rd_ptr) <= (rd_seen_meta - rd_ptr) && (rd_seen_meta - rd_ptr) <= fill)));
    l_wr_copies :
    assert (far_window || ((rd_ptr - wr_seen_meta) <= (rd_ptr - wr_seen) &&
        (wr_ptr - wr_seen) <= PtrW'(Depth) && (rd_ptr - wr_seen) <= (wr_ptr - wr_seen)));

    // The colored entries are written, read and held in order
    l_color_order :
    assert ((first_written_q || !first_read_q) &&
        (second_written_q || !second_read_q) && (first_written_q || !second_written_q) &&
        (first_read_q || !second_read_q));
    l_first_live : assert (!first_live || first_ahead < fill);
    l_second_live : assert (!second_live || second_ahead < fill);
    l_color_queue : assert (!(first_live && second_live) || first_ahead < second_ahead);
  end

  // Every live entry holds its own color and no other entry is colored
  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
    logic live;

    assign live = AddrW'(AddrW'(slot) - rd_ptr[AddrW-1:0]) < fill;

    always_comb begin
      if (live) begin
        l_slot_first :
        assert ((u_fifo.mem_q[slot] == ColorFirst) ==
            (first_live && first_slot_q[AddrW-1:0] == AddrW'(slot)));
        l_slot_second :
        assert ((u_fifo.mem_q[slot] == ColorSecond) ==
            (second_live && second_slot_q[AddrW-1:0] == AddrW'(slot)));
        l_slot_plain : assert (u_fifo.mem_q[slot] != 2'd3);
      end
    end
  end

  // Overflow count

  localparam int unsigned OverflowW = 3;
  localparam int unsigned TallyW = 4;
  // Read edges after the last refused frame by which every pulse is out
  localparam int unsigned DrainEdges = 5;

  function automatic logic [OverflowW-1:0] count_of(input logic [OverflowW-1:0] gray);
    logic [OverflowW-1:0] bin;
    bin[OverflowW-1] = gray[OverflowW-1];
    for (int i = int'(OverflowW) - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  if (CheckOverflow) begin : g_overflow
    logic [          1:0] wr_edges_q = '0;
    logic [          1:0] rd_edges_seen_q = '0;
    logic [   TallyW-1:0] refused_q;
    logic                 refused_toggle_q;
    logic [   TallyW-1:0] pulses_q;
    logic                 toggle_seen_q;
    logic [          2:0] quiet_q;
    logic [OverflowW-1:0] sent;
    logic [OverflowW-1:0] meta;
    logic [OverflowW-1:0] seen;
    logic [OverflowW-1:0] done;
    logic [OverflowW-1:0] sent_kept;
    logic [OverflowW-1:0] meta_kept;

    // Let at most one write edge fall between two read edges, counting a
    // write edge at the same step as a read edge in the next read period
    always_ff @(posedge wr_clk) wr_edges_q <= wr_edges_q + 2'd1;
    always_ff @(posedge rd_clk) rd_edges_seen_q <= wr_edges_q;

    always_comb begin
      assume (2'(wr_edges_q - rd_edges_seen_q) <= 2'd1);
    end

    // Count refused frames and pulses since the core side's last reset
    always_ff @(posedge wr_clk or negedge rd_side_rst_n) begin
      if (!rd_side_rst_n) begin
        refused_q        <= '0;
        refused_toggle_q <= 1'b0;
      end else if (u_fifo.wr_overflow) begin
        refused_q        <= refused_q + TallyW'(1);
        refused_toggle_q <= !refused_toggle_q;
      end
    end

    always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
      if (!rd_side_rst_n) begin
        pulses_q      <= '0;
        toggle_seen_q <= 1'b0;
        quiet_q       <= '0;
      end else begin
        if (rd_overflow_q) pulses_q <= pulses_q + TallyW'(1);
        toggle_seen_q <= refused_toggle_q;
        if (toggle_seen_q != refused_toggle_q) quiet_q <= '0;
        else if (quiet_q != 3'(DrainEdges)) quiet_q <= quiet_q + 3'd1;
      end
    end

    // Never more pulses than refused frames, and all of them once quiet
    always_ff @(posedge rd_clk) begin
      if (rd_side_rst_n) begin
        a_overflow_not_extra : assert (TallyW'(refused_q - pulses_q) <= TallyW'(4));
        if (quiet_q == 3'(DrainEdges) && toggle_seen_q == refused_toggle_q) begin
          a_overflow_all_pulsed : assert (pulses_q == refused_q);
        end
      end
    end

    // Lemmas for the count crossing
    assign sent = u_fifo.wr_overflow_bin_q;
    assign meta = count_of(u_fifo.u_overflow_sync.meta_q);
    assign seen = u_fifo.rd_overflow_bin;
    assign done = u_fifo.rd_overflow_done_q;

    // Use the count that the core side still holds in place of the one a
    // front-end reset has cleared
    assign sent_kept = far_window ? OverflowW'(refused_q) : sent;
    assign meta_kept = (far_window && !far_first) ? sent_kept : meta;

    always_comb begin
      l_overflow_gray : assert (u_fifo.wr_overflow_gray_q == (sent ^ (sent >> 1)));
      l_overflow_reset : assert (rd_side_rst_n || (sent == '0 && refused_q == '0));
      l_overflow_far :
      assert (!far_window || (sent == '0 && (far_first || u_fifo.u_overflow_sync.meta_q == '0)));
      l_overflow_meta :
      assert (OverflowW'(sent_kept - meta_kept) <= OverflowW'(2'(wr_edges_q - rd_edges_seen_q)));
      l_overflow_seen : assert (OverflowW'(meta_kept - seen) <= OverflowW'(1));
      l_overflow_done : assert (OverflowW'(seen - done) <= OverflowW'(1));
      l_overflow_quiet :
      assert (OverflowW'(sent_kept - meta_kept) ==
          OverflowW'(toggle_seen_q != refused_toggle_q) && (quiet_q < 3'd1 || seen == meta_kept) &&
          (quiet_q < 3'd2 || done == seen) && (quiet_q < 3'd3 || !rd_overflow_q));
      l_overflow_tally :
      assert (OverflowW'(refused_q) == sent_kept && TallyW'(refused_q - pulses_q -
          TallyW'(rd_overflow_q)) == TallyW'(OverflowW'(sent_kept - done)));
    end
  end

endmodule
