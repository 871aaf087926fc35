// Output stream assertions

`ifndef SYNTHESIS
// The reset is sampled by the assertions, which is not a second use as a flop reset
/* verilator lint_off SYNCASYNCNET */
module jbf_out_checker
  import jbf_pkg::*;
#(
    parameter int unsigned FifoCountW = $clog2(OutFifoDepth) + 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input out_cfg_t                     regs_out_cfg_q,
    input logic                         seq_all_fire_q,
    // Only the indices, the beam count and the depth are recorded
    /* verilator lint_off UNUSEDSIGNAL */
    input line_desc_t                   seq_all_line_q,
    // The sample values are checked by the benches, not here
    input out_sample_t                  post_out_sample_q,
    // Only the lane marks and the acquisition mark lines
    input afe_event_t                   afe_out_event_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [  NumLanes-1:0] echo_out_oow_q,
    input logic                         delay_out_lag_error_q,
    input logic                         post_out_saturated_q,
    input logic                         demod_out_clipped_q,
    input logic        [ AxisDataW-1:0] axis_tdata,
    input logic                         axis_tvalid,
    input logic                         axis_tready,
    input logic                         axis_tlast,
    input logic        [ AxisUserW-1:0] axis_tuser,
    input logic                         fifo_write,
    input logic        [ AxisUserW-1:0] fifo_write_user,
    input logic                         fifo_load,
    input logic        [FifoCountW-1:0] fifo_occupancy_q,
    input logic        [FifoCountW-1:0] fifo_mem_count_q,
    input logic                         token_take,
    input logic        [           1:0] token_count_q,
    input logic                         token_consume,
    input out_kind_e                    token_head_kind,
    input logic                         token_head_wide,
    input logic        [           1:0] line_count_q,
    input logic                         line_head_wide,
    input logic                         line_push,
    input logic                         line_pop
);

  // Beat kinds on TUSER and at the FIFO input
  localparam logic [1:0] KindSample = 2'b00;
  localparam logic [1:0] KindHeader = 2'b01;
  localparam logic [1:0] KindTrailer = 2'b10;
  localparam logic [1:0] KindReserved = 2'b11;

  // Header layout
  localparam int unsigned HeaderFrameLsb = 0;
  localparam int unsigned HeaderFiringLsb = 16;
  localparam int unsigned HeaderFirstBeamLsb = 26;
  localparam int unsigned HeaderBeamCountLsb = 38;
  localparam int unsigned HeaderPerBeamLsb = 41;
  localparam int unsigned HeaderDropLsb = 53;
  localparam int unsigned HeaderWideBit = 61;
  localparam int unsigned HeaderZeroLsb = 62;

  // Trailer layout
  localparam int unsigned TrailerCountLsb = 0;
  localparam int unsigned TrailerTruncatedBit = 16;
  localparam int unsigned TrailerAbortedBit = 17;
  localparam int unsigned TrailerLaneEventBit = 18;
  localparam int unsigned TrailerOutOfWindowBit = 19;
  localparam int unsigned TrailerSaturatedBit = 20;
  localparam int unsigned TrailerAcquiredBit = 21;
  localparam int unsigned TrailerLagRangeBit = 22;
  localparam int unsigned TrailerClippedBit = 23;
  localparam int unsigned TrailerWideBit = 24;
  localparam int unsigned TrailerZeroLowLsb = 25;
  localparam int unsigned TrailerFrameLsb = 32;
  localparam int unsigned TrailerFiringLsb = 48;
  localparam int unsigned TrailerZeroHighLsb = 58;

  // Field widths
  localparam int unsigned FrameW = 16;
  localparam int unsigned FiringW = 10;
  localparam int unsigned FirstBeamW = 12;
  localparam int unsigned BeamCountW = 3;
  localparam int unsigned PerBeamW = 12;
  localparam int unsigned DropW = 8;
  localparam int unsigned CountW = 16;
  localparam int unsigned HeaderZeroW = 2;
  localparam int unsigned TrailerZeroLowW = 7;
  localparam int unsigned TrailerZeroHighW = 6;
  localparam logic [BeamCountW-1:0] BeamCountMost = 3'd4;

  // Output FIFO entries, the output register included, and the room rules
  localparam int unsigned FifoEntries = 64;
  localparam int unsigned OccupancyW = $clog2(FifoEntries) + 1;
  localparam logic [OccupancyW-1:0] RoomTwoMost = OccupancyW'(FifoEntries - 2);
  localparam logic [OccupancyW-1:0] RoomOneMost = OccupancyW'(FifoEntries - 1);

  // Records of the lines at jbf_out and of the packets in the FIFO. At most two lines wait
  // (a_line_overflow), so four line records never wrap onto a line that is still in use.
  localparam int unsigned RecordDepth = 4;
  localparam int unsigned RecordPtrW = $clog2(RecordDepth);
  localparam int unsigned LineSeqW = 32;
  localparam int unsigned CycleW = 64;
  localparam int unsigned PacketSlots = 64;
  localparam int unsigned PacketPtrW = $clog2(PacketSlots);
  localparam logic [DropW-1:0] DropMost = '1;

  // Age of the line fired last up to which an out-of-window event is not its own
  localparam int unsigned YoungCycles = 512;

  typedef struct packed {
    logic [FrameW-1:0] frame;
    logic [FiringW-1:0] firing;
    logic [FirstBeamW-1:0] first_beam;
    logic [BeamCountW-1:0] beam_count;
    logic [PerBeamW-1:0] per_beam;
    logic wide;
  } fire_record_t;

  typedef struct packed {
    logic [CountW-1:0] samples;
    logic aborted;
    logic saturated;
  } close_record_t;

  typedef struct packed {
    logic lane_event;
    logic out_of_window;
    logic acquired;
    logic lag_range;
    logic clipped;
  } line_marks_t;

  // Fire side
  fire_record_t fire_record;
  fire_record_t fire_record_q[RecordDepth];
  logic [LineSeqW-1:0] fire_seq_q;
  logic [LineSeqW-1:0] fired_count;
  logic [CycleW-1:0] cycle_q;
  logic [CycleW-1:0] fire_cycle_q;

  // Token side
  close_record_t close_record_q[RecordDepth];
  logic [LineSeqW-1:0] close_seq_q;
  logic [CountW-1:0] token_samples_q;
  logic [CountW-1:0] token_samples_next;
  logic token_saturated_q;
  logic token_saturated_next;
  logic token_line_open;
  logic [BeamCountW-1:0] token_beam_count;
  logic token_sample;
  logic token_close;

  // Line events
  logic [LineSeqW-1:0] done_seq_q;
  logic [LineSeqW-1:0] done_count;
  logic [LineSeqW-1:0] line_young;
  logic [LineSeqW-1:0] line_older;
  logic young_fired;
  logic older_fired;
  logic young_open;
  logic older_open;
  logic young_live;
  logic older_live;
  logic young_recent;
  logic oow_older;
  logic event_lane;
  logic event_oow;
  logic event_acquired;
  logic event_lag;
  logic event_clipped;
  line_marks_t young_must;
  line_marks_t young_may;
  line_marks_t older_must;
  line_marks_t older_may;
  line_marks_t mark_must_q[RecordDepth];
  line_marks_t mark_may_q[RecordDepth];

  // Write side
  logic [OccupancyW-1:0] occupancy_q;
  logic write_header;
  logic write_sample;
  logic write_trailer;
  logic write_open_q;
  fire_record_t write_record;
  logic write_wide_q;
  logic [LineSeqW-1:0] write_line_q;
  logic write_token_sample;
  logic write_token_marker;
  logic [CountW-1:0] write_samples_q;
  logic [CountW-1:0] write_samples_next;
  logic [CountW-1:0] write_line_samples;
  logic [CountW-1:0] write_line_samples_q;
  logic write_cut_q;
  logic beat_due;
  fire_record_t packet_fire_q[PacketSlots];
  logic [LineSeqW-1:0] packet_seq_q[PacketSlots];
  close_record_t packet_close_q[PacketSlots];
  line_marks_t packet_must_q[PacketSlots];
  line_marks_t packet_may_q[PacketSlots];
  logic [PacketPtrW-1:0] packet_push_q;
  logic [PacketPtrW-1:0] packet_pop_q;

  // Stream side
  logic axis_take;
  logic take_header;
  logic take_sample;
  logic take_trailer;
  logic [FrameW-1:0] header_frame;
  logic [FiringW-1:0] header_firing;
  logic [FirstBeamW-1:0] header_first_beam;
  logic [BeamCountW-1:0] header_beam_count;
  logic [PerBeamW-1:0] header_per_beam;
  logic [DropW-1:0] header_drop;
  logic header_wide;
  logic [HeaderZeroW-1:0] header_zero;
  logic [CountW-1:0] header_samples;
  logic [CountW-1:0] header_beats;
  fire_record_t header_record;
  logic [LineSeqW-1:0] header_line;
  logic [LineSeqW-1:0] header_skipped;
  logic [DropW-1:0] header_drop_due;
  logic [CountW-1:0] trailer_count;
  logic trailer_truncated;
  logic trailer_aborted;
  logic trailer_saturated;
  line_marks_t trailer_marks;
  logic trailer_wide;
  logic [FrameW-1:0] trailer_frame;
  logic [FiringW-1:0] trailer_firing;
  logic [TrailerZeroLowW-1:0] trailer_zero_low;
  logic [TrailerZeroHighW-1:0] trailer_zero_high;
  logic trailer_cut;
  close_record_t packet_close;
  line_marks_t marks_missing;
  line_marks_t marks_spurious;
  logic packet_open_q;
  logic packet_wide_q;
  logic [FrameW-1:0] packet_frame_q;
  logic [FiringW-1:0] packet_firing_q;
  logic [CountW-1:0] packet_beats_q;
  logic [CountW-1:0] packet_full_q;
  logic [LineSeqW-1:0] stream_seq_q;

  // Take the line as fired, with POST.WIDE and the decimation of the fire cycle
  always_comb begin
    fire_record.frame = seq_all_line_q.frame_index;
    fire_record.firing = seq_all_line_q.firing_index;
    fire_record.first_beam = seq_all_line_q.first_beam;
    fire_record.beam_count = BeamCountW'(seq_all_line_q.scan.beam_count_m1) + BeamCountW'(1);
    fire_record.per_beam = seq_all_line_q.scan.depth >> regs_out_cfg_q.decim_log2;
    fire_record.wide = regs_out_cfg_q.out_wide;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_seq_q <= '0;
      fire_cycle_q <= '0;
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + CycleW'(1);
      if (seq_all_fire_q) begin
        fire_seq_q   <= fire_seq_q + LineSeqW'(1);
        fire_cycle_q <= cycle_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_all_fire_q) begin
      fire_record_q[fire_seq_q[RecordPtrW-1:0]] <= fire_record;
    end
  end

  // Follow the tokens of the oldest open line, which a fire in the same cycle opens
  always_comb begin
    token_line_open = close_seq_q != fire_seq_q || seq_all_fire_q;
    token_beam_count = close_seq_q != fire_seq_q ?
        fire_record_q[close_seq_q[RecordPtrW-1:0]].beam_count : fire_record.beam_count;
    token_sample = token_line_open && post_out_sample_q.kind == OutSample;
    token_close = token_line_open &&
        (post_out_sample_q.kind == OutAbort || post_out_sample_q.kind == OutEnd ||
         (token_sample && post_out_sample_q.sample_last &&
          BeamCountW'(post_out_sample_q.beam) == token_beam_count - BeamCountW'(1)));
    token_samples_next = token_samples_q + CountW'(token_sample);
    token_saturated_next = token_saturated_q || (token_sample && post_out_saturated_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_seq_q <= '0;
      token_samples_q <= '0;
      token_saturated_q <= 1'b0;
    end else if (token_close) begin
      close_seq_q <= close_seq_q + LineSeqW'(1);
      token_samples_q <= '0;
      token_saturated_q <= 1'b0;
    end else if (token_sample) begin
      token_samples_q   <= token_samples_next;
      token_saturated_q <= token_saturated_next;
    end
  end

  always_ff @(posedge clk) begin
    if (token_close) begin
      close_record_q[close_seq_q[RecordPtrW-1:0]].samples   <= token_samples_next;
      close_record_q[close_seq_q[RecordPtrW-1:0]].aborted   <= post_out_sample_q.kind == OutAbort;
      close_record_q[close_seq_q[RecordPtrW-1:0]].saturated <= token_saturated_next;
    end
  end

  // Count the lines that are done at jbf_out, by their trailer or by their dropped end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seq_q <= '0;
    end else if (line_pop) begin
      done_seq_q <= done_seq_q + LineSeqW'(1);
    end
  end

  // Find the two lines that an event can reach, the line fired last and the one before it. A
  // line must take an event until its closing token arrives, and may take one until it is done,
  // because that token can wait in the token queue.
  always_comb begin
    fired_count  = fire_seq_q + LineSeqW'(seq_all_fire_q);
    done_count   = done_seq_q + LineSeqW'(line_pop);
    line_young   = fired_count - LineSeqW'(1);
    line_older   = fired_count - LineSeqW'(2);
    young_fired  = fired_count >= LineSeqW'(1);
    older_fired  = fired_count >= LineSeqW'(2);
    young_open   = young_fired && line_young >= close_seq_q;
    older_open   = older_fired && line_older >= close_seq_q;
    young_live   = young_fired && line_young >= done_count;
    older_live   = older_fired && line_older >= done_count;
    young_recent = seq_all_fire_q || cycle_q - fire_cycle_q < CycleW'(YoungCycles);
  end

  // Mark both lines with lane, acquisition and clamp events, and the line fired last with a lag
  // report. An out-of-window event goes to the older line while the younger one is recent, and
  // to the younger one after that. While the younger one is recent and the older one is done,
  // it marks no line. Between the older line's closing token and its end the older line may
  // take it, because the end depends on how long that token waits in the token queue.
  always_comb begin
    event_lane = |afe_out_event_q.mark;
    event_oow = |echo_out_oow_q;
    event_acquired = afe_out_event_q.acquired;
    event_lag = delay_out_lag_error_q;
    event_clipped = demod_out_clipped_q;
    oow_older = young_recent;

    young_must.lane_event = event_lane && young_open;
    young_must.out_of_window = event_oow && !oow_older && young_open;
    young_must.acquired = event_acquired && young_open;
    young_must.lag_range = event_lag && young_open;
    young_must.clipped = event_clipped && young_open;

    young_may.lane_event = event_lane && young_live;
    young_may.out_of_window = event_oow && !oow_older && young_live;
    young_may.acquired = event_acquired && young_live;
    young_may.lag_range = event_lag && young_live;
    young_may.clipped = event_clipped && young_live;

    older_must.lane_event = event_lane && older_open;
    older_must.out_of_window = event_oow && oow_older && older_open;
    older_must.acquired = event_acquired && older_open;
    older_must.lag_range = 1'b0;
    older_must.clipped = event_clipped && older_open;

    older_may.lane_event = event_lane && older_live;
    older_may.out_of_window = event_oow && oow_older && older_live;
    older_may.acquired = event_acquired && older_live;
    older_may.lag_range = 1'b0;
    older_may.clipped = event_clipped && older_live;
  end

  always_ff @(posedge clk) begin
    if (older_fired) begin
      mark_must_q[line_older[RecordPtrW-1:0]] <=
          line_marks_t'(mark_must_q[line_older[RecordPtrW-1:0]] | older_must);
      mark_may_q[line_older[RecordPtrW-1:0]] <=
          line_marks_t'(mark_may_q[line_older[RecordPtrW-1:0]] | older_may);
    end
    if (seq_all_fire_q) begin
      mark_must_q[line_young[RecordPtrW-1:0]] <= young_must;
      mark_may_q[line_young[RecordPtrW-1:0]]  <= young_may;
    end else if (young_fired) begin
      mark_must_q[line_young[RecordPtrW-1:0]] <=
          line_marks_t'(mark_must_q[line_young[RecordPtrW-1:0]] | young_must);
      mark_may_q[line_young[RecordPtrW-1:0]] <=
          line_marks_t'(mark_may_q[line_young[RecordPtrW-1:0]] | young_may);
    end
  end

  // Follow the packet being written, which belongs to the oldest line that is not done
  always_comb begin
    axis_take = axis_tvalid && axis_tready;
    write_header = fifo_write && fifo_write_user == KindHeader;
    write_sample = fifo_write && fifo_write_user == KindSample;
    write_trailer = fifo_write && fifo_write_user == KindTrailer;
    write_record = done_seq_q == fire_seq_q ?
        fire_record : fire_record_q[done_seq_q[RecordPtrW-1:0]];
    write_token_sample = write_open_q && token_consume && token_head_kind == OutSample;
    write_token_marker = write_open_q && token_consume &&
        (token_head_kind == OutAbort || token_head_kind == OutEnd);
    write_samples_next = write_samples_q + CountW'(write_token_sample);
    write_line_samples = CountW'(write_record.beam_count) * CountW'(write_record.per_beam);
  end

  // Find the sample beats that are due: each wide sample, every second 16-bit sample, and a
  // 16-bit sample left waiting when the line ends. Nothing is due once a beat has been cut.
  always_comb begin
    beat_due = !write_cut_q &&
        ((write_token_sample &&
          (write_wide_q || !write_samples_next[0] ||
           write_samples_next == write_line_samples_q)) ||
         (write_token_marker && !write_wide_q && write_samples_q[0]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
      write_open_q <= 1'b0;
      write_wide_q <= 1'b0;
      write_line_samples_q <= '0;
      write_line_q <= '0;
      write_samples_q <= '0;
      write_cut_q <= 1'b0;
      packet_push_q <= '0;
      packet_pop_q <= '0;
    end else begin
      if (fifo_write != axis_take) begin
        occupancy_q <= fifo_write ? occupancy_q + OccupancyW'(1) : occupancy_q - OccupancyW'(1);
      end
      if (write_header) begin
        write_open_q <= 1'b1;
        write_wide_q <= write_record.wide;
        write_line_samples_q <= write_line_samples;
        write_line_q <= done_seq_q;
        write_samples_q <= '0;
        write_cut_q <= 1'b0;
      end else begin
        if (write_trailer) begin
          write_open_q <= 1'b0;
        end
        if (write_token_sample) begin
          write_samples_q <= write_samples_next;
        end
        if (beat_due && !write_sample) begin
          write_cut_q <= 1'b1;
        end
      end
      if (write_trailer) begin
        packet_push_q <= packet_push_q + PacketPtrW'(1);
      end
      if (axis_take && axis_tuser == KindTrailer) begin
        packet_pop_q <= packet_pop_q + PacketPtrW'(1);
      end
    end
  end

  // Keep each packet's line, fire and events until its beats leave on the stream
  always_ff @(posedge clk) begin
    if (write_header) begin
      packet_fire_q[packet_push_q] <= write_record;
      packet_seq_q[packet_push_q]  <= done_seq_q;
    end
    if (write_trailer) begin
      packet_close_q[packet_push_q] <= close_record_q[write_line_q[RecordPtrW-1:0]];
      packet_must_q[packet_push_q]  <= mark_must_q[write_line_q[RecordPtrW-1:0]];
      packet_may_q[packet_push_q]   <= mark_may_q[write_line_q[RecordPtrW-1:0]];
    end
  end

  // Split the beat on the stream into its fields
  always_comb begin
    take_header = axis_take && axis_tuser == KindHeader;
    take_sample = axis_take && axis_tuser == KindSample;
    take_trailer = axis_take && axis_tuser == KindTrailer;

    header_frame = axis_tdata[HeaderFrameLsb+:FrameW];
    header_firing = axis_tdata[HeaderFiringLsb+:FiringW];
    header_first_beam = axis_tdata[HeaderFirstBeamLsb+:FirstBeamW];
    header_beam_count = axis_tdata[HeaderBeamCountLsb+:BeamCountW];
    header_per_beam = axis_tdata[HeaderPerBeamLsb+:PerBeamW];
    header_drop = axis_tdata[HeaderDropLsb+:DropW];
    header_wide = axis_tdata[HeaderWideBit];
    header_zero = axis_tdata[HeaderZeroLsb+:HeaderZeroW];

    trailer_count = axis_tdata[TrailerCountLsb+:CountW];
    trailer_truncated = axis_tdata[TrailerTruncatedBit];
    trailer_aborted = axis_tdata[TrailerAbortedBit];
    trailer_saturated = axis_tdata[TrailerSaturatedBit];
    trailer_marks.lane_event = axis_tdata[TrailerLaneEventBit];
    trailer_marks.out_of_window = axis_tdata[TrailerOutOfWindowBit];
    trailer_marks.acquired = axis_tdata[TrailerAcquiredBit];
    trailer_marks.lag_range = axis_tdata[TrailerLagRangeBit];
    trailer_marks.clipped = axis_tdata[TrailerClippedBit];
    trailer_wide = axis_tdata[TrailerWideBit];
    trailer_zero_low = axis_tdata[TrailerZeroLowLsb+:TrailerZeroLowW];
    trailer_frame = axis_tdata[TrailerFrameLsb+:FrameW];
    trailer_firing = axis_tdata[TrailerFiringLsb+:FiringW];
    trailer_zero_high = axis_tdata[TrailerZeroHighLsb+:TrailerZeroHighW];
    trailer_cut = trailer_truncated || trailer_aborted;
  end

  // Size the packet from its header, two samples a beat or one wide sample
  always_comb begin
    header_samples = CountW'(header_beam_count) * CountW'(header_per_beam);
    header_beats   = header_wide ? header_samples : (header_samples + CountW'(1)) >> 1;
  end

  // Look up the packet on the stream. The lines between two packets are the dropped ones, which
  // the header counts up to 255.
  always_comb begin
    header_record = packet_fire_q[packet_pop_q];
    header_line = packet_seq_q[packet_pop_q];
    header_skipped = header_line - stream_seq_q;
    header_drop_due = header_skipped >= LineSeqW'(DropMost) ? DropMost : DropW'(header_skipped);
    packet_close = packet_close_q[packet_pop_q];
    marks_missing = line_marks_t'(packet_must_q[packet_pop_q] & ~trailer_marks);
    marks_spurious = line_marks_t'(trailer_marks & ~packet_may_q[packet_pop_q]);
  end

  // Follow the packets on the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open_q <= 1'b0;
      packet_wide_q <= 1'b0;
      packet_frame_q <= '0;
      packet_firing_q <= '0;
      packet_beats_q <= '0;
      packet_full_q <= '0;
      stream_seq_q <= '0;
    end else if (take_header) begin
      packet_open_q <= 1'b1;
      packet_wide_q <= header_wide;
      packet_frame_q <= header_frame;
      packet_firing_q <= header_firing;
      packet_beats_q <= '0;
      packet_full_q <= header_beats;
      stream_seq_q <= header_line + LineSeqW'(1);
    end else if (take_trailer) begin
      packet_open_q <= 1'b0;
    end else if (take_sample) begin
      packet_beats_q <= packet_beats_q + CountW'(1);
    end
  end

  // Hold the package's flag positions to this layout. jbf_out builds its beats without them,
  // but the gate bench reads the stream through them.
  initial begin
    assert (TrailerTruncated == TrailerTruncatedBit && TrailerAborted == TrailerAbortedBit &&
            TrailerLaneEvent == TrailerLaneEventBit &&
            TrailerOutOfWindow == TrailerOutOfWindowBit &&
            TrailerSaturated == TrailerSaturatedBit && TrailerAcquired == TrailerAcquiredBit &&
            TrailerLagRange == TrailerLagRangeBit && TrailerClipped == TrailerClippedBit &&
            TrailerWide == TrailerWideBit && HeaderWide == HeaderWideBit)
    else $error("flag positions of jbf_pkg differ from the stream layout");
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

  a_axis_kind :
  assert property (@(posedge clk) disable iff (!rst_n) axis_tvalid |-> axis_tuser != KindReserved)
  else $error("TUSER 11 on the stream");

  // Check TLAST against the beat count of the packet's own header
  a_last_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_take && axis_tlast |->
      packet_open_q && axis_tuser == KindTrailer &&
      (packet_beats_q == packet_full_q || trailer_cut))
  else $error("TLAST on a beat that does not end its packet");

  a_last_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_take && packet_open_q && (packet_beats_q == packet_full_q || axis_tuser == KindTrailer) |->
      axis_tlast)
  else $error("TLAST missing on the last beat of a packet");

  // Check the output FIFO and its reservation for the trailer
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_write |-> occupancy_q <= RoomOneMost)
  else $error("output FIFO overflow");

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_load |-> fifo_mem_count_q != '0)
  else $error("output FIFO underflow");

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_occupancy_q == fifo_mem_count_q + FifoCountW'(axis_tvalid))
  else $error("output FIFO occupancy out of step");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_occupancy_q == FifoCountW'(occupancy_q))
  else $error("output FIFO occupancy differs from its writes and transfers");

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_write |->
      fifo_write_user != KindReserved && write_open_q == (fifo_write_user != KindHeader))
  else $error("header written inside a packet, or sample or trailer written outside one");

  a_room_header :
  assert property (@(posedge clk) disable iff (!rst_n) write_header |-> occupancy_q <= RoomTwoMost)
  else $error("header written with fewer than two free entries");

  a_room_sample :
  assert property (@(posedge clk) disable iff (!rst_n) write_sample |-> occupancy_q <= RoomTwoMost)
  else $error("sample beat written with fewer than two free entries");

  a_reserve_open :
  assert property (@(posedge clk) disable iff (!rst_n) write_open_q |-> occupancy_q <= RoomOneMost)
  else $error("open packet without room for its trailer");

  a_truncate_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_due && !write_sample |-> occupancy_q > RoomTwoMost)
  else $error("sample beat cut although two entries were free");

  a_beat_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_sample |-> beat_due)
  else $error("sample beat written while no beat was due");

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

  // Check the packet order and the header against the fire it belongs to
  a_packet_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_take |-> packet_open_q == (axis_tuser != KindHeader))
  else $error("header inside a packet, or sample or trailer beat outside one");

  a_header_zero :
  assert property (@(posedge clk) disable iff (!rst_n) take_header |-> header_zero == '0)
  else $error("header reserved bits not zero");

  a_header_beams :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_header |-> header_beam_count != '0 && header_beam_count <= BeamCountMost)
  else $error("header beam count out of range");

  a_header_fired :
  assert property (@(posedge clk) disable iff (!rst_n) write_header |-> done_seq_q < fired_count)
  else $error("header written with no fired line waiting");

  a_header_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_header |-> header_drop == header_drop_due)
  else $error("header drop count differs from the lines dropped since the previous packet");

  a_header_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_header |->
      header_frame == header_record.frame && header_firing == header_record.firing &&
      header_first_beam == header_record.first_beam)
  else $error("header indices differ from the fire of its line");

  a_header_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_header |->
      header_beam_count == header_record.beam_count && header_per_beam == header_record.per_beam)
  else $error("header beam count or samples per beam differ from the fire");

  a_header_format :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_header |-> header_wide == header_record.wide)
  else $error("header format differs from POST.WIDE at the fire");

  // Check the trailer against its header and the tokens of its line
  a_trailer_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer |-> trailer_zero_low == '0 && trailer_zero_high == '0)
  else $error("trailer reserved bits not zero");

  a_trailer_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer && packet_open_q |->
      trailer_frame == packet_frame_q && trailer_firing == packet_firing_q)
  else $error("trailer indices differ from the header");

  a_trailer_format :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer && packet_open_q |-> trailer_wide == packet_wide_q)
  else $error("trailer format differs from the header format");

  a_trailer_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer && packet_open_q |->
      (packet_wide_q ? trailer_count : (trailer_count >> 1) + CountW'(trailer_count[0])) ==
      packet_beats_q)
  else $error("trailer sample count does not match the sample beats of the packet");

  a_trailer_closed :
  assert property (@(posedge clk) disable iff (!rst_n) write_trailer |-> write_line_q < close_seq_q)
  else $error("trailer written before the token that closes its line");

  a_trailer_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer && packet_open_q |-> trailer_aborted == packet_close.aborted)
  else $error("trailer aborted flag differs from the token that closed the line");

  a_trailer_truncated :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer && packet_open_q |->
      trailer_count <= packet_close.samples &&
      trailer_truncated == (trailer_count < packet_close.samples))
  else $error("trailer truncated flag differs from the samples sent and delivered");

  // Check the event flags against the events that reached the unit while the line was open
  a_trailer_lane_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer && packet_open_q |-> !marks_missing.lane_event && !marks_spurious.lane_event)
  else $error("trailer lane-event flag differs from the lane events while the line was open");

  a_trailer_out_of_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer && packet_open_q |->
      !marks_missing.out_of_window && !marks_spurious.out_of_window)
  else $error("trailer out-of-window flag differs from the out-of-window events of the line");

  a_trailer_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer && packet_open_q |-> trailer_saturated == packet_close.saturated)
  else $error("trailer saturated flag differs from the saturated samples of the line");

  a_trailer_acquired :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer && packet_open_q |-> !marks_missing.acquired && !marks_spurious.acquired)
  else $error("trailer acquired flag differs from the acquisitions while the line was open");

  a_trailer_lag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer && packet_open_q |-> !marks_missing.lag_range && !marks_spurious.lag_range)
  else $error("trailer lag-range flag differs from the lag reports while the line was fired last");

  a_trailer_clipped :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_trailer && packet_open_q |-> !marks_missing.clipped && !marks_spurious.clipped)
  else $error("trailer clipped flag differs from the clamps while the line was open");

endmodule

bind jbf_out jbf_out_checker u_jbf_out_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_out_cfg_q       (regs_out_cfg_q),
    .seq_all_fire_q       (seq_all_fire_q),
    .seq_all_line_q       (seq_all_line_q),
    .post_out_sample_q    (post_out_sample_q),
    .afe_out_event_q      (afe_out_event_q),
    .echo_out_oow_q       (echo_out_oow_q),
    .delay_out_lag_error_q(delay_out_lag_error_q),
    .post_out_saturated_q (post_out_saturated_q),
    .demod_out_clipped_q  (demod_out_clipped_q),
    .axis_tdata           (axis_tdata),
    .axis_tvalid          (axis_tvalid),
    .axis_tready          (axis_tready),
    .axis_tlast           (axis_tlast),
    .axis_tuser           (axis_tuser),
    .fifo_write           (fifo_write),
    .fifo_write_user      (fifo_write_user),
    .fifo_load            (fifo_load),
    .fifo_occupancy_q     (fifo_occupancy_q),
    .fifo_mem_count_q     (fifo_mem_count_q),
    .token_take           (token_take),
    .token_count_q        (token_count_q),
    .token_consume        (token_consume),
    .token_head_kind      (token_head.kind),
    .token_head_wide      (token_head.wide),
    .line_count_q         (line_count_q),
    .line_head_wide       (line_head.wide),
    .line_push            (line_push),
    .line_pop             (line_pop)
);
`endif
