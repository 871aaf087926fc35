// APB register file

module jbf_regs
  import jbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [  ApbAddrW-1:0] apb_paddr,
    input  logic [  ApbDataW-1:0] apb_pwdata,
    input  logic [ApbDataW/8-1:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [  ApbDataW-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Configuration and control
    output cfg_t  regs_all_cfg_q,
    output ctrl_t regs_all_ctrl_q,

    // Sequencer
    input  logic                             seq_regs_fire_req_q,
    input  logic          [FiringIndexW-1:0] seq_regs_fire_addr_q,
    output logic                             regs_seq_fire_valid_q,
    output firing_entry_t                    regs_seq_fire_entry_q,
    output logic                             regs_seq_swap_pending_q,
    input  logic                             seq_regs_swap_apply_q,
    output logic                             regs_seq_copy_busy_q,
    input  logic                             seq_regs_scanning_q,
    input  logic                             seq_regs_frozen_q,
    input  line_desc_t                       seq_regs_line_q,
    input  seq_event_t                       seq_regs_event_q,

    // Status and events from the datapath
    input afe_event_t                afe_regs_event_q,
    input logic       [NumLanes-1:0] afe_regs_lane_up_q,
    input sched_t                    afe_regs_sched_q,
    input logic       [NumLanes-1:0] echo_regs_oow_q,
    input logic                      post_regs_saturated_q,
    input logic                      demod_regs_clipped_q,
    input out_event_t                out_regs_event_q,

    output logic irq
);

  localparam int unsigned WordAddrW = ApbAddrW - 2;
  localparam int unsigned CountW = 32;
  localparam int unsigned OowCountW = $clog2(NumLanes + 1);
  // Block identifier "JBF" and release 1.0
  localparam logic [23:0] IdBlock = 24'h4A_4246;
  localparam logic [3:0] IdMajor = 4'd1;
  localparam logic [3:0] IdMinor = 4'd0;
  localparam logic [ApbDataW-1:0] IdValue = {IdBlock, IdMajor, IdMinor};

  // Word offsets of the control registers
  localparam logic [5:0] IdxId = 6'h00;
  localparam logic [5:0] IdxCtrl = 6'h01;
  localparam logic [5:0] IdxCmd = 6'h02;
  localparam logic [5:0] IdxStatus = 6'h03;
  localparam logic [5:0] IdxErr = 6'h04;
  localparam logic [5:0] IdxIrqEn = 6'h05;
  localparam logic [5:0] IdxLaneErr = 6'h06;
  localparam logic [5:0] IdxLaneSilent = 6'h07;
  localparam logic [5:0] IdxLaneEn = 6'h08;
  localparam logic [5:0] IdxPosition = 6'h09;
  localparam logic [5:0] IdxOowCount = 6'h0A;
  localparam logic [5:0] IdxDropCount = 6'h0B;
  localparam logic [5:0] IdxTruncCount = 6'h0C;
  localparam logic [5:0] IdxAcqCount = 6'h0D;
  localparam logic [5:0] LastScanIndex = 6'h0A;

  typedef enum logic [3:0] {
    RegionNone,
    RegionControl,
    RegionScan,
    RegionPattern,
    RegionChanMap,
    RegionDeadMask,
    RegionGainTrim,
    RegionElementX,
    RegionElementZ,
    RegionScanTable,
    RegionFiring
  } region_e;

  // APB request decode
  logic [WordAddrW-1:0] word_addr;
  region_e region;
  logic [ApbDataW-1:0] write_mask;
  logic [ApbDataW-1:0] write_word;
  logic [ApbDataW-1:0] write_ones;
  logic [ApbDataW-1:0] read_word;
  logic [ApbDataW-1:0] control_read_word;
  logic [ApbDataW-1:0] scan_read_word;
  logic full_strobe;

  // APB response
  logic apb_issued_q;
  logic apb_complete;
  logic reg_issue;
  logic fire_issue;
  logic reg_write;
  logic fire_rdata_valid_q;
  logic [ApbDataW-1:0] fire_rdata;
  logic copy_busy_q;

  // Control registers
  logic ctrl_run_q;
  logic ctrl_freeze_q;
  logic ctrl_trig_ext_q;
  logic [NumLanes-1:0] lane_enable_q;
  logic [3:0] cmd_pulse_q;
  logic swap_pending_q;
  logic [ErrBits-1:0] err_q;
  logic [ErrBits-1:0] irq_enable_q;
  logic [4*NumLanes-1:0] lane_err_q;
  logic [NumLanes-1:0] lane_silent_q;
  logic [CountW-1:0] oow_count_q;
  logic [CountW-1:0] drop_count_q;
  logic [CountW-1:0] trunc_count_q;
  logic [CountW-1:0] acq_count_q;
  logic [OowCountW-1:0] oow_events;
  logic [ErrBits-1:0] err_set;
  logic [4*NumLanes-1:0] lane_err_set;

  // Decode the word address into a region
  assign word_addr = apb_paddr[ApbAddrW-1:2];

  always_comb begin
    region = RegionNone;
    if (apb_paddr[15:8] == 8'h00) begin
      if (apb_paddr[7:2] <= IdxAcqCount) begin
        region = RegionControl;
      end
    end else if (apb_paddr[15:8] == 8'h01) begin
      if (apb_paddr[7:2] <= LastScanIndex) begin
        region = RegionScan;
      end else if (apb_paddr[7:6] == 2'b01) begin
        region = RegionPattern;
      end
    end else if (apb_paddr[15:7] == 9'h004) begin
      region = RegionChanMap;
    end else if (apb_paddr[15:4] == 12'h028) begin
      region = RegionDeadMask;
    end else if (apb_paddr[15:8] == 8'h03) begin
      region = RegionGainTrim;
    end else if (apb_paddr[15:9] == 7'h02) begin
      region = RegionElementX;
    end else if (apb_paddr[15:9] == 7'h03) begin
      region = RegionElementZ;
    end else if (apb_paddr[15:7] == 9'h010) begin
      region = RegionScanTable;
    end else if (apb_paddr[15:12] == 4'h1) begin
      region = RegionFiring;
    end
  end

  // Merge byte strobes into the addressed word
  always_comb begin
    for (int b = 0; b < ApbDataW / 8; b++) begin
      write_mask[8*b+:8] = {8{apb_pstrb[b]}};
    end
  end

  assign full_strobe = &apb_pstrb;
  assign write_word  = (control_read_word & ~write_mask) | (apb_pwdata & write_mask);
  assign write_ones  = apb_pwdata & write_mask;

  // Read the control registers
  always_comb begin
    control_read_word = '0;
    unique case (apb_paddr[7:2])
      IdxId: control_read_word = IdValue;
      IdxCtrl: control_read_word = {29'd0, ctrl_trig_ext_q, ctrl_freeze_q, ctrl_run_q};
      IdxStatus: begin
        control_read_word[0] = afe_regs_sched_q.run;
        control_read_word[1] = seq_regs_scanning_q;
        control_read_word[2] = seq_regs_frozen_q;
        // Show a swap command still on its way to the pending flag, so
        // that the read right behind CMD.SWAP already sees the request
        control_read_word[3] = swap_pending_q || cmd_pulse_q[2];
        control_read_word[4] = copy_busy_q;
        control_read_word[8+:NumLanes] = afe_regs_lane_up_q;
      end
      IdxErr: control_read_word[ErrBits-1:0] = err_q;
      IdxIrqEn: control_read_word[ErrBits-1:0] = irq_enable_q;
      IdxLaneErr: control_read_word = lane_err_q;
      IdxLaneSilent: control_read_word[NumLanes-1:0] = lane_silent_q;
      IdxLaneEn: control_read_word[NumLanes-1:0] = lane_enable_q;
      IdxPosition: begin
        control_read_word[FrameCountW-1:0]  = seq_regs_line_q.frame_index;
        control_read_word[16+:FiringIndexW] = seq_regs_line_q.firing_index;
      end
      IdxOowCount: control_read_word = oow_count_q;
      IdxDropCount: control_read_word = drop_count_q;
      IdxTruncCount: control_read_word = trunc_count_q;
      IdxAcqCount: control_read_word = acq_count_q;
      default: control_read_word = '0;
    endcase
  end

  // Merge control writes with the control word alone, to keep the table reads
  // out of the control register inputs. Every scan table merges its own writes.
  assign read_word = region == RegionControl ? control_read_word : scan_read_word;

  // Issue each transfer once, tables only outside the copy-back
  assign apb_complete = apb_psel && apb_penable && apb_pready;
  assign fire_issue = apb_psel && !apb_issued_q && region == RegionFiring &&
      (!apb_pwrite || full_strobe) && !copy_busy_q && !seq_regs_swap_apply_q;
  assign reg_issue = apb_psel && !apb_issued_q &&
      (region != RegionFiring || (apb_pwrite && !full_strobe));
  assign reg_write = apb_complete && apb_pwrite && !apb_pslverr && region != RegionFiring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_issued_q <= 1'b0;
      apb_pready   <= 1'b0;
      apb_pslverr  <= 1'b0;
    end else if (apb_complete) begin
      apb_issued_q <= 1'b0;
      apb_pready   <= 1'b0;
      apb_pslverr  <= 1'b0;
    end else if (reg_issue) begin
      apb_issued_q <= 1'b1;
      apb_pready   <= 1'b1;
      apb_pslverr  <= region == RegionNone || region == RegionFiring;
    end else if (fire_issue) begin
      apb_issued_q <= 1'b1;
      apb_pready   <= apb_pwrite;
    end else if (fire_rdata_valid_q) begin
      apb_pready <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= '0;
    end else if (reg_issue) begin
      apb_prdata <= apb_pwrite ? '0 : read_word;
    end else if (fire_rdata_valid_q) begin
      apb_prdata <= fire_rdata;
    end
  end

  // Firing table
  jbf_regs_fire u_fire (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_fire_start        (fire_issue),
      .apb_fire_write        (apb_pwrite),
      .apb_fire_addr         (word_addr[FiringIndexW-1:0]),
      .apb_fire_wdata        (apb_pwdata),
      .fire_apb_rdata_valid_q(fire_rdata_valid_q),
      .fire_apb_rdata        (fire_rdata),
      .seq_regs_fire_req_q   (seq_regs_fire_req_q),
      .seq_regs_fire_addr_q  (seq_regs_fire_addr_q),
      .regs_seq_fire_valid_q (regs_seq_fire_valid_q),
      .regs_seq_fire_entry_q (regs_seq_fire_entry_q),
      .seq_regs_swap_apply_q (seq_regs_swap_apply_q),
      .fire_copy_busy_q      (copy_busy_q)
  );

  assign regs_seq_copy_busy_q = copy_busy_q;

  // Direct control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_run_q <= 1'b0;
      ctrl_freeze_q <= 1'b0;
      ctrl_trig_ext_q <= 1'b0;
      lane_enable_q <= '1;
      irq_enable_q <= '0;
    end else if (reg_write && region == RegionControl) begin
      if (apb_paddr[7:2] == IdxCtrl) begin
        ctrl_run_q <= write_word[0];
        ctrl_freeze_q <= write_word[1];
        ctrl_trig_ext_q <= write_word[2];
      end
      if (apb_paddr[7:2] == IdxLaneEn) begin
        lane_enable_q <= write_word[NumLanes-1:0];
      end
      if (apb_paddr[7:2] == IdxIrqEn) begin
        irq_enable_q <= write_word[ErrBits-1:0];
      end
    end
  end

  // Command pulses, one cycle after the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pulse_q <= '0;
    end else if (reg_write && region == RegionControl && apb_paddr[7:2] == IdxCmd) begin
      cmd_pulse_q <= write_ones[3:0];
    end else begin
      cmd_pulse_q <= '0;
    end
  end

  // Swap request, cleared by the apply unless requested again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pending_q <= 1'b0;
    end else if (cmd_pulse_q[2]) begin
      swap_pending_q <= 1'b1;
    end else if (seq_regs_swap_apply_q) begin
      swap_pending_q <= 1'b0;
    end
  end

  assign regs_seq_swap_pending_q = swap_pending_q;

  always_comb begin
    regs_all_ctrl_q.run = ctrl_run_q;
    regs_all_ctrl_q.freeze = ctrl_freeze_q;
    regs_all_ctrl_q.trig_ext = ctrl_trig_ext_q;
    regs_all_ctrl_q.lane_enable = lane_enable_q;
    regs_all_ctrl_q.single_pulse = cmd_pulse_q[0];
    regs_all_ctrl_q.abort_pulse = cmd_pulse_q[1];
    regs_all_ctrl_q.reacquire_pulse = cmd_pulse_q[3];
  end

  // Collect events into sticky flags
  always_comb begin
    lane_err_set = {
      afe_regs_event_q.overflow,
      afe_regs_event_q.lost,
      afe_regs_event_q.missing,
      afe_regs_event_q.slip
    };
    err_set = '0;
    err_set[ErrAcquired] = afe_regs_event_q.acquired;
    err_set[ErrSilent] = |afe_regs_event_q.silent;
    err_set[ErrOutOfWindow] = |echo_regs_oow_q;
    err_set[ErrTruncated] = out_regs_event_q.truncated;
    err_set[ErrDropped] = out_regs_event_q.dropped;
    err_set[ErrPriStretch] = seq_regs_event_q.pri_stretch;
    err_set[ErrTriggerEarly] = seq_regs_event_q.trigger_early;
    err_set[ErrConfigInvalid] = seq_regs_event_q.config_invalid;
    err_set[ErrSaturated] = post_regs_saturated_q;
    err_set[ErrLane] = |lane_err_set;
    err_set[ErrLagRange] = out_regs_event_q.lag_range;
    err_set[ErrClipped] = demod_regs_clipped_q;
  end

  // A flag raised in the cycle of its clear stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
      lane_err_q <= '0;
      lane_silent_q <= '0;
    end else begin
      logic [ErrBits-1:0] err_clear;
      logic [4*NumLanes-1:0] lane_err_clear;
      logic [NumLanes-1:0] lane_silent_clear;
      err_clear = '0;
      lane_err_clear = '0;
      lane_silent_clear = '0;
      if (reg_write && region == RegionControl) begin
        if (apb_paddr[7:2] == IdxErr) begin
          err_clear = write_ones[ErrBits-1:0];
        end
        if (apb_paddr[7:2] == IdxLaneErr) begin
          lane_err_clear = write_ones;
        end
        if (apb_paddr[7:2] == IdxLaneSilent) begin
          lane_silent_clear = write_ones[NumLanes-1:0];
        end
      end
      err_q <= (err_q & ~err_clear) | err_set;
      lane_err_q <= (lane_err_q & ~lane_err_clear) | lane_err_set;
      lane_silent_q <= (lane_silent_q & ~lane_silent_clear) | afe_regs_event_q.silent;
    end
  end

  // Count events, saturating at all ones
  // A write clears the count, and events of the same cycle are counted after the clear.
  always_comb begin
    oow_events = '0;
    for (int l = 0; l < NumLanes; l++) begin
      oow_events = oow_events + OowCountW'(echo_regs_oow_q[l]);
    end
  end

  function automatic logic [CountW-1:0] count_next(
      input logic [CountW-1:0] count, input logic clear, input logic [OowCountW-1:0] events);
    logic [CountW:0] sum;
    sum = (clear ? '0 : {1'b0, count}) + (CountW + 1)'(events);
    return sum[CountW] ? '1 : sum[CountW-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oow_count_q   <= '0;
      drop_count_q  <= '0;
      trunc_count_q <= '0;
      acq_count_q   <= '0;
    end else begin
      logic written;
      written = reg_write && region == RegionControl;
      oow_count_q <= count_next(oow_count_q, written && apb_paddr[7:2] == IdxOowCount, oow_events);
      drop_count_q <= count_next(
          drop_count_q,
          written && apb_paddr[7:2] == IdxDropCount,
          OowCountW'(out_regs_event_q.dropped)
      );
      trunc_count_q <= count_next(
          trunc_count_q,
          written && apb_paddr[7:2] == IdxTruncCount,
          OowCountW'(out_regs_event_q.truncated)
      );
      acq_count_q <= count_next(
          acq_count_q,
          written && apb_paddr[7:2] == IdxAcqCount,
          OowCountW'(afe_regs_event_q.acquired)
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(err_q & irq_enable_q);
    end
  end

  // Scan registers, shadow and active
  jbf_regs_scan u_scan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .scan_write           (reg_write),
      .select_scalar        (region == RegionScan),
      .select_pattern       (region == RegionPattern),
      .select_chan_map      (region == RegionChanMap),
      .select_dead_mask     (region == RegionDeadMask),
      .select_gain_trim     (region == RegionGainTrim),
      .select_element_x     (region == RegionElementX),
      .select_element_z     (region == RegionElementZ),
      .select_scan_table    (region == RegionScanTable),
      .scan_word            (word_addr[6:0]),
      .write_data           (apb_pwdata),
      .write_mask           (write_mask),
      .scan_read_word       (scan_read_word),
      .seq_regs_swap_apply_q(seq_regs_swap_apply_q),
      .regs_all_cfg_q       (regs_all_cfg_q)
  );

  // Fields the register file does not use
  logic unused_inputs;
  assign unused_inputs = ^{
    apb_pprot,
    apb_paddr[1:0],
    word_addr[WordAddrW-1:FiringIndexW],
    write_word[ApbDataW-1:ErrBits],
    seq_regs_line_q.first_beam,
    seq_regs_line_q.fire_round,
    seq_regs_line_q.firing,
    seq_regs_line_q.scan,
    afe_regs_event_q.mark,
    afe_regs_sched_q.cycle,
    afe_regs_sched_q.round
  };

endmodule
