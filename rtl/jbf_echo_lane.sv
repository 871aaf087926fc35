// Echo ring lane

module jbf_echo_lane
  import jbf_pkg::*;
#(
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned RingSamples = RingDepth,
    parameter int unsigned IndexW = RingIndexW
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  echo_lane_run_q1,
    input  logic           [$clog2(Channels)-1:0] echo_lane_position_q1,
    input  echo_write_t                           demod_echo_write_q,
    input  weighted_pair_t                        apod_echo_pair_q,
    output window_pair_t                          echo_sum_pair_q,
    output logic                                  echo_all_oow_q
);

  // Ring geometry
  localparam int unsigned ChannelIdxW = $clog2(Channels);
  localparam int unsigned Banks = TapCount;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned Groups = (Channels >= 4) ? 4 : Channels;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned GroupChannels = Channels / Groups;
  localparam int unsigned GroupShift = $clog2(GroupChannels);
  localparam int unsigned Depth = 256;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RowW = $clog2(RingSamples) - BankW;
  localparam int unsigned WordW = 2 * IqW;
  localparam int unsigned CountW = $clog2(RingSamples) + 1;
  localparam int unsigned HalfSlot = Channels / 2;

  // The held test needs an index range wider than the ring
  if (IndexW <= $clog2(RingSamples)) begin : g_index_check
    $error("jbf_echo_lane: IndexW must exceed the width of RingSamples");
  end

  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [IndexW-1:0]   index;
    iq_t sample;
  } held_write_t;

  // Split a channel into its group and its row block
  function automatic logic [GroupW-1:0] group_of(input logic [ChannelW-1:0] channel);
    return GroupW'(channel >> GroupShift);
  endfunction

  function automatic logic [AddrW-1:0] address_of(input logic [ChannelW-1:0] channel,
                                                  input logic [RowW-1:0] row);
    return (AddrW'(channel & ChannelW'(GroupChannels - 1)) << RowW) | AddrW'(row);
  endfunction

  logic pair_data_d0;

  // Write hold
  logic [Groups-1:0] hold_valid_q;
  held_write_t hold_q[Groups];
  logic [Groups-1:0] release_d;
  held_write_t release_write_d;

  // Read pipeline
  weighted_pair_t pair_q1;
  weighted_pair_t pair_q2;
  weighted_pair_t pair_q3;
  weighted_pair_t pair_q4;
  logic read_q1;
  logic read_q2;
  logic read_q3;
  logic read_q4;
  logic [RowW-1:0] row_d1[Banks];
  logic [AddrW-1:0] read_addr_q2[Banks];
  logic [GroupW-1:0] read_group_q2;
  logic [GroupW-1:0] read_group_q3;
  logic [IndexW-1:0] tap_index_q2[TapCount];
  logic [IndexW-1:0] tap_index_q3[TapCount];
  logic [IndexW-1:0] newest_q3;
  logic [CountW-1:0] count_q3;
  logic [WordW-1:0] bank_word_q4[Banks];
  logic [TapCount-1:0] held_q4;

  // Write port
  logic write_valid_q2;
  logic [BankW-1:0] write_bank_q2;
  logic [GroupW-1:0] write_group_q2;
  logic [AddrW-1:0] write_addr_q2;
  logic [WordW-1:0] write_word_q2;
  logic [ChannelW-1:0] write_channel_q2;
  logic [IndexW-1:0] write_index_q2;

  // Per-channel write history
  logic [IndexW-1:0] newest_q[Channels];
  logic [CountW-1:0] count_q[Channels];

  // Macros
  logic [Banks-1:0][Groups-1:0] macro_read;
  logic [Banks-1:0][Groups-1:0] macro_write;
  logic [WordW-1:0] macro_rdata[Banks][Groups];

  // Output
  window_pair_t out_d4;
  logic oow_d4;

  assign pair_data_d0 = apod_echo_pair_q.pair.kind == PairData;
  // Release a held write when the read is half a slot away from its channel,
  // or at once while no cadence is in the pair stream
  always_comb begin
    release_d = '0;
    release_write_d = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (hold_valid_q[g] && (!echo_lane_run_q1 ||
          hold_q[g].channel[ChannelIdxW-1:0] + ChannelIdxW'(HalfSlot) == echo_lane_position_q1)) begin
        release_d = '0;
        release_d[g] = 1'b1;
        release_write_d = hold_q[g];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
    end else begin
      for (int g = 0; g < Groups; g++) begin
        if (demod_echo_write_q.valid && group_of(demod_echo_write_q.channel) == GroupW'(g)) begin
          hold_valid_q[g] <= 1'b1;
        end else if (release_d[g]) begin
          hold_valid_q[g] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < Groups; g++) begin
      if (demod_echo_write_q.valid && group_of(demod_echo_write_q.channel) == GroupW'(g)) begin
        hold_q[g] <= '{
            channel: demod_echo_write_q.channel,
            index: demod_echo_write_q.index[IndexW-1:0],
            sample : '{i: demod_echo_write_q.i, q: demod_echo_write_q.q}
        };
      end
    end
  end

  // Register the write for the macros
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q2 <= 1'b0;
    end else begin
      write_valid_q2 <= |release_d;
    end
  end

  always_ff @(posedge clk) begin
    if (|release_d) begin
      write_bank_q2 <= release_write_d.index[BankW-1:0];
      write_group_q2 <= group_of(release_write_d.channel);
      write_addr_q2 <= address_of(release_write_d.channel, release_write_d.index[BankW+:RowW]);
      write_word_q2 <= release_write_d.sample;
      write_channel_q2 <= release_write_d.channel;
      write_index_q2 <= release_write_d.index;
    end
  end

  // Track the newest index and the run of consecutive writes per channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_q <= '{default: '0};
      count_q  <= '{default: '0};
    end else if (write_valid_q2) begin
      for (int c = 0; c < Channels; c++) begin
        if (write_channel_q2 == ChannelW'(c)) begin
          newest_q[c] <= write_index_q2;
          if (count_q[c] != '0 && write_index_q2 == newest_q[c] + IndexW'(1)) begin
            if (count_q[c] != CountW'(RingSamples)) begin
              count_q[c] <= count_q[c] + CountW'(1);
            end
          end else begin
            count_q[c] <= CountW'(1);
          end
        end
      end
    end
  end

  // Address each residue bank
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      row_d1[b] = pair_q1.pair.window_index[BankW+:RowW] +
          RowW'(BankW'(b) < pair_q1.pair.window_index[BankW-1:0]);
    end
  end

  // Follow the macro read of each data pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q1 <= 1'b0;
      read_q2 <= 1'b0;
      read_q3 <= 1'b0;
      read_q4 <= 1'b0;
    end else begin
      read_q1 <= pair_data_d0;
      read_q2 <= read_q1;
      read_q3 <= read_q2;
      read_q4 <= read_q3;
    end
  end

  // Reset the token pipeline so that nothing taken in reset reaches the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q1 <= '0;
      pair_q2 <= '0;
      pair_q3 <= '0;
      pair_q4 <= '0;
    end else begin
      pair_q1 <= apod_echo_pair_q;
      pair_q2 <= pair_q1;
      pair_q3 <= pair_q2;
      pair_q4 <= pair_q3;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      read_addr_q2[b] <= address_of(pair_q1.pair.channel, row_d1[b]);
    end
    read_group_q2 <= group_of(pair_q1.pair.channel);
    read_group_q3 <= read_group_q2;
    for (int t = 0; t < TapCount; t++) begin
      tap_index_q2[t] <= pair_q1.pair.window_index[IndexW-1:0] + IndexW'(t);
    end
    tap_index_q3 <= tap_index_q2;
  end

  // Drive the macros, one read group and at most one write per cycle
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int g = 0; g < Groups; g++) begin
        macro_read[b][g] = read_q2 && read_group_q2 == GroupW'(g);
        macro_write[b][g] = write_valid_q2 && write_bank_q2 == BankW'(b) &&
            write_group_q2 == GroupW'(g);
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar g = 0; g < Groups; g++) begin : g_group
      jbf_ram_sp #(
          .Depth(Depth),
          .Width(WordW)
      ) u_ram (
          .clk  (clk),
          .ce   (macro_read[b][g] || macro_write[b][g]),
          .we   (macro_write[b][g]),
          .addr (macro_write[b][g] ? write_addr_q2 : read_addr_q2[b]),
          .wdata(write_word_q2),
          .rdata(macro_rdata[b][g])
      );
    end
  end

  // Check each tap against the channel's history as the macros saw it
  always_ff @(posedge clk) begin
    newest_q3 <= newest_q[pair_q2.pair.channel[ChannelIdxW-1:0]];
    count_q3  <= count_q[pair_q2.pair.channel[ChannelIdxW-1:0]];
  end

  // Select the read group before the first register. The 4:1 mux after the
  // 220 ps macro access still leaves most of the cycle free.
  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      bank_word_q4[b] <= macro_rdata[b][read_group_q3];
    end
    for (int t = 0; t < TapCount; t++) begin
      held_q4[t] <= (newest_q3 - tap_index_q3[t]) < IndexW'(count_q3);
    end
  end

  // Rotate the banks into tap order and blank what the ring cannot supply
  always_comb begin
    out_d4 = '0;
    out_d4.wpair = pair_q4;
    oow_d4 = 1'b0;
    if (read_q4) begin
      for (int t = 0; t < TapCount; t++) begin
        if (held_q4[t] && !pair_q4.pair.tap_before_start[t]) begin
          out_d4.taps[t] = bank_word_q4[BankW'(pair_q4.pair.window_index[BankW-1:0]+BankW'(t))];
        end
        if (!held_q4[t] && !pair_q4.pair.tap_before_start[t] && pair_q4.in_aperture &&
            !pair_q4.dead && pair_q4.weight != '0) begin
          oow_d4 = 1'b1;
        end
      end
    end
    out_d4.out_of_window = oow_d4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      echo_sum_pair_q <= '0;
      echo_all_oow_q  <= 1'b0;
    end else begin
      echo_sum_pair_q <= out_d4;
      echo_all_oow_q  <= oow_d4;
    end
  end

endmodule
