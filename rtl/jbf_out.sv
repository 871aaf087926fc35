// Line packets and AXI4-Stream output

module jbf_out
  import jbf_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  out_cfg_t                    regs_out_cfg_q,
    input  logic                        seq_all_fire_q,
    // Only the indices, the beam count and the depth are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_desc_t                  seq_all_line_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  out_sample_t                 post_out_sample_q,
    // Only the line marks and the acquisition are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  afe_event_t                  afe_out_event_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ NumLanes-1:0] echo_out_oow_q,
    input  logic                        delay_out_lag_error_q,
    input  logic                        post_out_saturated_q,
    input  logic                        demod_out_clipped_q,
    output logic                        out_seq_line_done_q,
    output out_event_t                  out_regs_event_q,
    output logic        [AxisDataW-1:0] axis_tdata,
    output logic                        axis_tvalid,
    input  logic                        axis_tready,
    output logic                        axis_tlast,
    output logic        [AxisUserW-1:0] axis_tuser
);

  localparam int unsigned LineSlots = 2;
  localparam int unsigned TokenSlots = 2;
  localparam int unsigned FifoPtrW = $clog2(OutFifoDepth);
  localparam int unsigned FifoCountW = FifoPtrW + 1;
  localparam int unsigned DropCountW = 8;
  localparam int unsigned SentCountW = 16;
  // A beat holds two 16-bit samples or one wide sample
  localparam int unsigned HalfW = AxisDataW / 2;
  localparam int unsigned BeamCountW = 3;
  localparam int unsigned YoungCycles = 512;
  localparam int unsigned YoungW = $clog2(YoungCycles + 1);

  typedef struct packed {
    logic [FrameCountW-1:0] frame_index;
    logic [FiringIndexW-1:0] firing_index;
    logic [LineCountW-1:0] first_beam;
    logic [BeamW-1:0] beam_last;
    logic [DepthW-1:0] samples_per_beam;
    logic wide;
    logic lane_event;
    logic out_of_window;
    logic saturated;
    logic acquired;
    logic lag_range;
    logic clipped;
  } out_line_t;

  typedef struct packed {
    logic [1:0] zero;
    logic wide;
    logic [DropCountW-1:0] drop_count;
    logic [DepthW-1:0] samples_per_beam;
    logic [BeamCountW-1:0] beam_count;
    logic [LineCountW-1:0] first_beam;
    logic [FiringIndexW-1:0] firing_index;
    logic [FrameCountW-1:0] frame_index;
  } out_header_t;

  typedef struct packed {
    logic [5:0] zero_high;
    logic [FiringIndexW-1:0] firing_index;
    logic [FrameCountW-1:0] frame_index;
    logic [6:0] zero_low;
    logic wide;
    logic clipped;
    logic lag_range;
    logic acquired;
    logic saturated;
    logic out_of_window;
    logic lane_event;
    logic aborted;
    logic truncated;
    logic [SentCountW-1:0] sample_count;
  } out_trailer_t;

  typedef struct packed {
    logic [AxisUserW-1:0] user;
    logic last;
    logic [AxisDataW-1:0] data;
  } out_beat_t;

  typedef enum logic [1:0] {
    HeadHeader = 2'd0,
    HeadOpen = 2'd1,
    HeadDrop = 2'd2,
    HeadTrailer = 2'd3
  } head_state_e;

  // Line queue
  out_line_t [LineSlots-1:0] line_q;
  logic [1:0] line_count_q;
  out_line_t line_new;
  out_line_t line_head;
  logic line_push;
  logic line_pop;

  // Registered events
  logic event_lane_q;
  logic event_oow_q;
  logic event_acquired_q;
  logic event_lag_q;
  logic event_clipped_q;
  logic [YoungW-1:0] since_fire_q;
  logic young_recent;
  logic [LineSlots-1:0] oow_mark;
  logic [LineSlots-1:0] lag_mark;

  // Token queue
  out_sample_t [TokenSlots-1:0] token_q;
  logic [TokenSlots-1:0] token_saturated_q;
  logic [1:0] token_count_q;
  logic token_valid;
  // The line start flag is not needed once the header is written. The format is packed as the
  // line queue holds it, and jbf_out_checker compares the token's format with it.
  /* verilator lint_off UNUSEDSIGNAL */
  out_sample_t token_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic token_head_saturated;
  logic [HalfW-1:0] token_narrow;
  logic token_take;
  logic token_consume;
  logic token_close;

  // Head packet
  head_state_e head_state_q;
  head_state_e head_state_next;
  logic [SentCountW-1:0] sent_count_q;
  logic truncated_q;
  logic aborted_q;
  logic half_valid_q;
  logic [HalfW-1:0] half_sample_q;
  logic [DropCountW-1:0] drop_count_q;

  // Engine decisions
  logic write_header;
  logic write_sample;
  logic write_trailer;
  logic [HalfW-1:0] beat_upper;
  logic [HalfW-1:0] beat_lower;
  logic [1:0] beat_samples;
  logic hold_half;
  logic release_half;
  logic truncate_now;
  logic drop_now;
  logic mark_saturated;
  logic packet_reset;

  // FIFO. The data and the beat kind are kept in separate arrays, each within the 4,096 bits
  // allowed for one flop array, and the last flag follows from the kind.
  logic [AxisDataW-1:0] fifo_data_q[OutFifoDepth];
  logic [AxisUserW-1:0] fifo_user_q[OutFifoDepth];
  logic [FifoPtrW-1:0] fifo_wr_ptr_q;
  logic [FifoPtrW-1:0] fifo_rd_ptr_q;
  logic [FifoCountW-1:0] fifo_mem_count_q;
  logic [FifoCountW-1:0] fifo_occupancy_q;
  logic fifo_write;
  logic [AxisUserW-1:0] fifo_write_user;
  logic [AxisDataW-1:0] fifo_write_data;
  out_header_t header_beat;
  out_trailer_t trailer_beat;
  logic fifo_load;
  logic axis_take;
  logic room_two;
  out_beat_t axis_beat_q;

  // Capture the fired line
  always_comb begin
    line_new = '0;
    line_new.frame_index = seq_all_line_q.frame_index;
    line_new.firing_index = seq_all_line_q.firing_index;
    line_new.first_beam = seq_all_line_q.first_beam;
    line_new.beam_last = seq_all_line_q.scan.beam_count_m1;
    line_new.samples_per_beam = seq_all_line_q.scan.depth >> regs_out_cfg_q.decim_log2;
    line_new.wide = regs_out_cfg_q.out_wide;
    line_head = line_q[0];
    line_push = seq_all_fire_q;
  end

  // Register the event inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_lane_q <= 1'b0;
      event_oow_q <= 1'b0;
      event_acquired_q <= 1'b0;
      event_lag_q <= 1'b0;
      event_clipped_q <= 1'b0;
    end else begin
      event_lag_q <= delay_out_lag_error_q;
      event_lane_q <= |afe_out_event_q.mark;
      event_oow_q <= |echo_out_oow_q;
      event_acquired_q <= afe_out_event_q.acquired;
      event_clipped_q <= demod_out_clipped_q;
    end
  end

  // Count cycles since the last fire, up to 512
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_fire_q <= YoungW'(YoungCycles);
    end else if (seq_all_fire_q) begin
      since_fire_q <= '0;
    end else if (since_fire_q != YoungW'(YoungCycles)) begin
      since_fire_q <= since_fire_q + 1'b1;
    end
  end

  // Give an out-of-window event to the line whose pairs are in the ring, and a lag report to
  // the newest line. The line fired last reads no pair in its first 512 cycles, so an event then
  // belongs to the line before it, or to no line once that one is done.
  assign young_recent = since_fire_q != YoungW'(YoungCycles);

  always_comb begin
    oow_mark = '0;
    lag_mark = '0;
    if (line_count_q == 2'd2) begin
      oow_mark[0] = event_oow_q && young_recent;
      oow_mark[1] = event_oow_q && !young_recent;
      lag_mark[1] = event_lag_q;
    end else begin
      oow_mark[0] = event_oow_q && !young_recent;
      lag_mark[0] = event_lag_q;
    end
  end

  // Keep the line queue, marking open lines with new events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
      line_count_q <= 2'd0;
    end else begin
      for (int k = 0; k < LineSlots; k++) begin
        if (line_count_q > 2'(k)) begin
          line_q[k].lane_event <= line_q[k].lane_event | event_lane_q;
          line_q[k].out_of_window <= line_q[k].out_of_window | oow_mark[k];
          line_q[k].lag_range <= line_q[k].lag_range | lag_mark[k];
          line_q[k].acquired <= line_q[k].acquired | event_acquired_q;
          line_q[k].clipped <= line_q[k].clipped | event_clipped_q;
        end
      end
      if (mark_saturated) begin
        line_q[0].saturated <= 1'b1;
      end
      if (line_pop) begin
        line_q[0] <= line_q[1];
        line_q[0].lane_event <= line_q[1].lane_event | event_lane_q;
        line_q[0].out_of_window <= line_q[1].out_of_window | oow_mark[1];
        line_q[0].lag_range <= line_q[1].lag_range | lag_mark[1];
        line_q[0].acquired <= line_q[1].acquired | event_acquired_q;
        line_q[0].clipped <= line_q[1].clipped | event_clipped_q;
      end
      if (line_push) begin
        if (line_count_q == 2'd0 || (line_count_q == 2'd1 && line_pop)) begin
          line_q[0] <= line_new;
        end else begin
          line_q[1] <= line_new;
        end
      end
      if (line_push && !line_pop && line_count_q != 2'(LineSlots)) begin
        line_count_q <= line_count_q + 2'd1;
      end else if (line_pop && !line_push) begin
        line_count_q <= line_count_q - 2'd1;
      end
    end
  end

  // Queue the tokens from the post filter. An abort can follow a sample by one cycle, and a
  // pending header can delay the sample by one more, so two entries are needed.
  always_comb begin
    token_take = post_out_sample_q.kind != OutIdle;
    token_valid = token_count_q != 2'd0;
    token_head = token_q[0];
    token_head_saturated = token_saturated_q[0];
    // A 16-bit sample takes half a beat, I in its lower 16 bits
    token_narrow = {token_head.q[IqW-1:0], token_head.i[IqW-1:0]};
    token_close = token_valid &&
        (token_head.kind == OutAbort || token_head.kind == OutEnd ||
         (token_head.kind == OutSample && token_head.sample_last &&
          token_head.beam == line_head.beam_last));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= '0;
      token_saturated_q <= '0;
      token_count_q <= 2'd0;
    end else begin
      if (token_consume) begin
        token_q[0] <= token_q[1];
        token_saturated_q[0] <= token_saturated_q[1];
      end
      if (token_take) begin
        if (token_count_q == 2'd0 || (token_count_q == 2'd1 && token_consume)) begin
          token_q[0] <= post_out_sample_q;
          token_saturated_q[0] <= post_out_saturated_q;
        end else begin
          token_q[1] <= post_out_sample_q;
          token_saturated_q[1] <= post_out_saturated_q;
        end
      end
      if (token_take && !token_consume && token_count_q != 2'(TokenSlots)) begin
        token_count_q <= token_count_q + 2'd1;
      end else if (token_consume && !token_take) begin
        token_count_q <= token_count_q - 2'd1;
      end
    end
  end

  // Decide this cycle's FIFO write
  always_comb begin
    room_two = fifo_occupancy_q <= FifoCountW'(OutFifoDepth - 2);

    head_state_next = head_state_q;
    write_header = 1'b0;
    write_sample = 1'b0;
    write_trailer = 1'b0;
    beat_upper = '0;
    beat_lower = '0;
    beat_samples = 2'd0;
    hold_half = 1'b0;
    release_half = 1'b0;
    truncate_now = 1'b0;
    drop_now = 1'b0;
    mark_saturated = 1'b0;
    token_consume = 1'b0;
    line_pop = 1'b0;
    packet_reset = 1'b0;

    if (line_count_q == 2'd0) begin
      // Discard a marker that arrives with no line fired
      token_consume   = token_valid;
      head_state_next = HeadHeader;
    end else begin
      unique case (head_state_q)
        HeadHeader: begin
          if (room_two) begin
            write_header = 1'b1;
            head_state_next = HeadOpen;
          end else if (token_valid) begin
            drop_now = 1'b1;
            head_state_next = HeadDrop;
          end
        end

        HeadOpen: begin
          if (token_valid) begin
            token_consume  = 1'b1;
            mark_saturated = token_head.kind == OutSample && token_head_saturated;
            // A wide sample is a beat of its own. Two 16-bit samples share a beat, the earlier
            // one waiting in the lower half.
            if (token_head.kind == OutSample && !truncated_q) begin
              if (line_head.wide) begin
                beat_lower   = token_head.i;
                beat_upper   = token_head.q;
                beat_samples = 2'd1;
              end else if (half_valid_q) begin
                beat_lower   = half_sample_q;
                beat_upper   = token_narrow;
                beat_samples = 2'd2;
                release_half = 1'b1;
              end else if (token_close) begin
                beat_lower   = token_narrow;
                beat_samples = 2'd1;
              end else begin
                hold_half = 1'b1;
              end
            end else if (token_head.kind != OutSample && half_valid_q && !truncated_q) begin
              beat_lower   = half_sample_q;
              beat_samples = 2'd1;
              release_half = 1'b1;
            end
            if (beat_samples != 2'd0) begin
              if (room_two) begin
                write_sample = 1'b1;
              end else begin
                truncate_now = 1'b1;
              end
            end
            if (token_close) begin
              head_state_next = HeadTrailer;
            end
          end
        end

        HeadTrailer: begin
          // Every other write leaves one entry free, so the trailer always fits
          write_trailer = 1'b1;
          line_pop = 1'b1;
          packet_reset = 1'b1;
          head_state_next = HeadHeader;
        end

        default: begin
          if (token_valid) begin
            token_consume = 1'b1;
            if (token_close) begin
              line_pop = 1'b1;
              packet_reset = 1'b1;
              head_state_next = HeadHeader;
            end
          end
        end
      endcase
    end
  end

  // Track the head packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_state_q <= HeadHeader;
      sent_count_q <= '0;
      truncated_q <= 1'b0;
      aborted_q <= 1'b0;
      half_valid_q <= 1'b0;
      drop_count_q <= '0;
    end else begin
      head_state_q <= head_state_next;
      if (packet_reset) begin
        sent_count_q <= '0;
        truncated_q <= 1'b0;
        aborted_q <= 1'b0;
        half_valid_q <= 1'b0;
      end else begin
        if (write_sample) begin
          sent_count_q <= sent_count_q + SentCountW'(beat_samples);
        end
        if (truncate_now) begin
          truncated_q <= 1'b1;
        end
        if (token_consume && token_head.kind == OutAbort && head_state_q == HeadOpen) begin
          aborted_q <= 1'b1;
        end
        if (hold_half) begin
          half_valid_q <= 1'b1;
        end else if (release_half || truncate_now) begin
          half_valid_q <= 1'b0;
        end
      end
      if (write_header) begin
        drop_count_q <= '0;
      end else if (drop_now && drop_count_q != '1) begin
        drop_count_q <= drop_count_q + DropCountW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_half) begin
      half_sample_q <= token_narrow;
    end
  end

  // Form the beat
  always_comb begin
    header_beat = '0;
    header_beat.frame_index = line_head.frame_index;
    header_beat.firing_index = line_head.firing_index;
    header_beat.first_beam = line_head.first_beam;
    header_beat.beam_count = BeamCountW'(line_head.beam_last) + BeamCountW'(1);
    header_beat.samples_per_beam = line_head.samples_per_beam;
    header_beat.drop_count = drop_count_q;
    header_beat.wide = line_head.wide;

    trailer_beat = '0;
    trailer_beat.sample_count = sent_count_q;
    trailer_beat.truncated = truncated_q;
    trailer_beat.aborted = aborted_q;
    trailer_beat.lane_event = line_head.lane_event;
    trailer_beat.out_of_window = line_head.out_of_window;
    trailer_beat.saturated = line_head.saturated;
    trailer_beat.acquired = line_head.acquired;
    trailer_beat.lag_range = line_head.lag_range;
    trailer_beat.clipped = line_head.clipped;
    trailer_beat.wide = line_head.wide;
    trailer_beat.frame_index = line_head.frame_index;
    trailer_beat.firing_index = line_head.firing_index;

    fifo_write = write_header || write_sample || write_trailer;
    if (write_header) begin
      fifo_write_user = UserHeader;
      fifo_write_data = header_beat;
    end else if (write_trailer) begin
      fifo_write_user = UserTrailer;
      fifo_write_data = trailer_beat;
    end else begin
      fifo_write_user = UserSample;
      fifo_write_data = {beat_upper, beat_lower};
    end
  end

  // Run the output FIFO, whose last entry is the AXI4-Stream register
  always_comb begin
    axis_take = axis_tvalid && axis_tready;
    fifo_load = (!axis_tvalid || axis_tready) && fifo_mem_count_q != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_mem_count_q <= '0;
      fifo_occupancy_q <= '0;
      axis_tvalid <= 1'b0;
    end else begin
      if (fifo_write) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + FifoPtrW'(1);
      end
      if (fifo_load) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + FifoPtrW'(1);
      end
      if (fifo_write != fifo_load) begin
        fifo_mem_count_q <= fifo_write ? fifo_mem_count_q + FifoCountW'(1) :
            fifo_mem_count_q - FifoCountW'(1);
      end
      if (fifo_write != axis_take) begin
        fifo_occupancy_q <= fifo_write ? fifo_occupancy_q + FifoCountW'(1) :
            fifo_occupancy_q - FifoCountW'(1);
      end
      if (fifo_load) begin
        axis_tvalid <= 1'b1;
      end else if (axis_take) begin
        axis_tvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_write) begin
      fifo_data_q[fifo_wr_ptr_q] <= fifo_write_data;
      fifo_user_q[fifo_wr_ptr_q] <= fifo_write_user;
    end
  end

  // Reset the output beat, so that TDATA, TUSER and TLAST are known from reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axis_beat_q <= '0;
    end else if (fifo_load) begin
      axis_beat_q.data <= fifo_data_q[fifo_rd_ptr_q];
      axis_beat_q.user <= fifo_user_q[fifo_rd_ptr_q];
      axis_beat_q.last <= fifo_user_q[fifo_rd_ptr_q] == UserTrailer;
    end
  end

  assign axis_tdata = axis_beat_q.data;
  assign axis_tuser = axis_beat_q.user;
  assign axis_tlast = axis_beat_q.last;

  // Report line completion and per-line events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seq_line_done_q <= 1'b0;
      out_regs_event_q <= '0;
    end else begin
      out_seq_line_done_q <= line_pop;
      out_regs_event_q.truncated <= truncate_now;
      out_regs_event_q.dropped <= drop_now;
      out_regs_event_q.lag_range <= event_lag_q;
    end
  end

endmodule
