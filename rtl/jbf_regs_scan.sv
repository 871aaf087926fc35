// Shadow and active scan registers

module jbf_regs_scan
  import jbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access from the APB slave
    input  logic                scan_write,
    input  logic                select_scalar,
    input  logic                select_pattern,
    input  logic                select_chan_map,
    input  logic                select_dead_mask,
    input  logic                select_gain_trim,
    input  logic                select_element_x,
    input  logic                select_element_z,
    input  logic                select_scan_table,
    input  logic [         6:0] scan_word,
    input  logic [ApbDataW-1:0] write_word,
    output logic [ApbDataW-1:0] scan_read_word,

    input  logic seq_regs_swap_apply_q,
    output cfg_t regs_all_cfg_q
);

  localparam int unsigned ScanWordW = 32;

  // Word offsets of the scalar registers
  localparam logic [5:0] IdxFiringCount = 6'h00;
  localparam logic [5:0] IdxArray = 6'h01;
  localparam logic [5:0] IdxCurveRadius = 6'h02;
  localparam logic [5:0] IdxNcoStep = 6'h03;
  localparam logic [5:0] IdxDemod = 6'h04;
  localparam logic [5:0] IdxApod = 6'h05;
  localparam logic [5:0] IdxApodCos = 6'h06;
  localparam logic [5:0] IdxReadLag = 6'h07;
  localparam logic [5:0] IdxSysOffset = 6'h08;
  localparam logic [5:0] IdxPost = 6'h09;
  localparam logic [5:0] IdxTxAperture = 6'h0A;

  // Scalar scan registers, one struct for each copy
  typedef struct packed {
    logic [FiringIndexW:0] firing_count;
    array_type_e array_type;
    logic [ElementW-1:0] element_last;
    logic [CurveW-1:0] curve_radius;
    logic [PhaseW-1:0] nco_step;
    logic [3:0] dc_shift;
    logic [7:0] fnumber;
    window_e window;
    logic [7:0] tukey_taper;
    logic [15:0] cos_limit;
    logic [LagW-1:0] read_lag;
    logic [DelayW-1:0] sys_offset;
    logic [1:0] decim_log2;
    logic [15:0] out_gain;
    logic [CoordW-1:0] tx_aperture;
  } scan_scalar_t;

  localparam scan_scalar_t ScanScalarReset = '{
      firing_count: 11'd1,
      array_type: ArrayLinear,
      element_last: 7'h7F,
      curve_radius: '0,
      nco_step: '0,
      dc_shift: '0,
      fnumber: 8'h20,
      window: WindowRect,
      tukey_taper: '0,
      cos_limit: '0,
      read_lag: '0,
      sys_offset: '0,
      decim_log2: '0,
      out_gain: 16'h0100,
      tx_aperture: '0
  };

  // Shadow and active copies
  scan_scalar_t shadow_scalar_q;
  scan_scalar_t active_scalar_q;
  pattern_t [NumPatterns-1:0] shadow_pattern_q;
  pattern_t [NumPatterns-1:0] active_pattern_q;
  logic [NumPatterns-1:0] active_pattern_valid_q;
  logic [NumElements-1:0][ElementW-1:0] shadow_channel_map_q;
  logic [NumElements-1:0][ElementW-1:0] active_channel_map_q;
  logic [NumElements-1:0] shadow_dead_mask_q;
  logic [NumElements-1:0] active_dead_mask_q;
  logic [NumElements-1:0][GainW-1:0] shadow_gain_trim_q;
  logic [NumElements-1:0][GainW-1:0] active_gain_trim_q;
  logic [NumElements-1:0][CoordW-1:0] shadow_element_x_q;
  logic [NumElements-1:0][CoordW-1:0] active_element_x_q;
  logic [NumElements-1:0][CoordW-1:0] shadow_element_z_q;
  logic [NumElements-1:0][CoordW-1:0] active_element_z_q;
  logic [NumElements-1:0][CoordFracW-1:0] shadow_element_x_frac_q;
  logic [NumElements-1:0][CoordFracW-1:0] active_element_x_frac_q;
  logic [NumElements-1:0][CoordFracW-1:0] shadow_element_z_frac_q;
  logic [NumElements-1:0][CoordFracW-1:0] active_element_z_frac_q;
  scan_entry_t [ScanEntries-1:0] shadow_scan_q;
  scan_entry_t [ScanEntries-1:0] active_scan_q;

  logic [NumPatterns-1:0] shadow_pattern_valid;


  // Read the shadow copy
  always_comb begin
    logic [ElementW-1:0] element;
    logic [ScanIndexW-1:0] scan;
    logic [1:0] pattern;
    element = scan_word[ElementW-1:0];
    scan = scan_word[ScanIndexW:1];
    pattern = scan_word[3:2];
    scan_read_word = '0;
    if (select_scalar) begin
      unique case (scan_word[5:0])
        IdxFiringCount: scan_read_word[FiringIndexW:0] = shadow_scalar_q.firing_count;
        IdxArray: begin
          scan_read_word[1:0] = shadow_scalar_q.array_type;
          scan_read_word[8+:ElementW] = shadow_scalar_q.element_last;
        end
        IdxCurveRadius: scan_read_word[CurveW-1:0] = shadow_scalar_q.curve_radius;
        IdxNcoStep: scan_read_word[PhaseW-1:0] = shadow_scalar_q.nco_step;
        IdxDemod: scan_read_word[3:0] = shadow_scalar_q.dc_shift;
        IdxApod: begin
          scan_read_word[7:0]   = shadow_scalar_q.fnumber;
          scan_read_word[9:8]   = shadow_scalar_q.window;
          scan_read_word[23:16] = shadow_scalar_q.tukey_taper;
        end
        IdxApodCos: scan_read_word[15:0] = shadow_scalar_q.cos_limit;
        IdxReadLag: scan_read_word[LagW-1:0] = shadow_scalar_q.read_lag;
        IdxSysOffset: scan_read_word[DelayW-1:0] = shadow_scalar_q.sys_offset;
        IdxPost: begin
          scan_read_word[1:0]   = shadow_scalar_q.decim_log2;
          scan_read_word[31:16] = shadow_scalar_q.out_gain;
        end
        IdxTxAperture: scan_read_word[CoordW-1:0] = shadow_scalar_q.tx_aperture;
        default: scan_read_word = '0;
      endcase
    end else if (select_pattern) begin
      unique case (scan_word[1:0])
        2'd0: scan_read_word = shadow_pattern_q[pattern].levels[15:0];
        2'd1: scan_read_word = shadow_pattern_q[pattern].levels[31:16];
        2'd2: begin
          scan_read_word[5:0] = shadow_pattern_q[pattern].length;
          scan_read_word[16+:HalfCycleW] = shadow_pattern_q[pattern].half_cycle;
        end
        default: scan_read_word[15:0] = shadow_pattern_q[pattern].centroid;
      endcase
    end else if (select_chan_map) begin
      for (int j = 0; j < 4; j++) begin
        scan_read_word[8*j+:ElementW] = shadow_channel_map_q[{scan_word[4:0], 2'(j)}];
      end
    end else if (select_dead_mask) begin
      scan_read_word = shadow_dead_mask_q[32*scan_word[1:0]+:32];
    end else if (select_gain_trim) begin
      scan_read_word[GainW-1:0] = shadow_gain_trim_q[{scan_word[5:0], 1'b0}];
      scan_read_word[16+:GainW] = shadow_gain_trim_q[{scan_word[5:0], 1'b1}];
    end else if (select_element_x) begin
      scan_read_word[CoordW-1:0] = shadow_element_x_q[element];
      scan_read_word[CoordFracLsb+:CoordFracW] = shadow_element_x_frac_q[element];
    end else if (select_element_z) begin
      scan_read_word[CoordW-1:0] = shadow_element_z_q[element];
      scan_read_word[CoordFracLsb+:CoordFracW] = shadow_element_z_frac_q[element];
    end else if (select_scan_table) begin
      if (scan_word[0]) begin
        scan_read_word = shadow_scan_q[scan][2*ScanWordW-1:ScanWordW];
      end else begin
        scan_read_word = shadow_scan_q[scan][ScanWordW-1:0];
      end
    end
  end

  // Shadow scalar registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_scalar_q <= ScanScalarReset;
    end else if (scan_write && select_scalar) begin
      unique case (scan_word[5:0])
        IdxFiringCount: shadow_scalar_q.firing_count <= write_word[FiringIndexW:0];
        IdxArray: begin
          shadow_scalar_q.array_type   <= array_type_e'(write_word[1:0]);
          shadow_scalar_q.element_last <= write_word[8+:ElementW];
        end
        IdxCurveRadius: shadow_scalar_q.curve_radius <= write_word[CurveW-1:0];
        IdxNcoStep: shadow_scalar_q.nco_step <= write_word[PhaseW-1:0];
        IdxDemod: shadow_scalar_q.dc_shift <= write_word[3:0];
        IdxApod: begin
          shadow_scalar_q.fnumber <= write_word[7:0];
          shadow_scalar_q.window <= window_e'(write_word[9:8]);
          shadow_scalar_q.tukey_taper <= write_word[23:16];
        end
        IdxApodCos: shadow_scalar_q.cos_limit <= write_word[15:0];
        IdxReadLag: shadow_scalar_q.read_lag <= write_word[LagW-1:0];
        IdxSysOffset: shadow_scalar_q.sys_offset <= write_word[DelayW-1:0];
        IdxPost: begin
          shadow_scalar_q.decim_log2 <= write_word[1:0];
          shadow_scalar_q.out_gain   <= write_word[31:16];
        end
        IdxTxAperture: shadow_scalar_q.tx_aperture <= write_word[CoordW-1:0];
        default: ;
      endcase
    end
  end

  // Shadow pulse patterns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_pattern_q <= '0;
    end else if (scan_write && select_pattern) begin
      unique case (scan_word[1:0])
        2'd0: shadow_pattern_q[scan_word[3:2]].levels[15:0] <= write_word;
        2'd1: shadow_pattern_q[scan_word[3:2]].levels[31:16] <= write_word;
        2'd2: begin
          shadow_pattern_q[scan_word[3:2]].length <= write_word[5:0];
          shadow_pattern_q[scan_word[3:2]].half_cycle <= write_word[16+:HalfCycleW];
        end
        default: shadow_pattern_q[scan_word[3:2]].centroid <= write_word[15:0];
      endcase
    end
  end

  // Shadow channel map, identity after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumElements; s++) begin
        shadow_channel_map_q[s] <= ElementW'(s);
      end
    end else if (scan_write && select_chan_map) begin
      for (int j = 0; j < 4; j++) begin
        shadow_channel_map_q[{scan_word[4:0], 2'(j)}] <= write_word[8*j+:ElementW];
      end
    end
  end

  // Shadow dead mask and gain trim
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_dead_mask_q <= '0;
    end else if (scan_write && select_dead_mask) begin
      shadow_dead_mask_q[32*scan_word[1:0]+:32] <= write_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_gain_trim_q <= {NumElements{GainW'(12'h400)}};
    end else if (scan_write && select_gain_trim) begin
      shadow_gain_trim_q[{scan_word[5:0], 1'b0}] <= write_word[GainW-1:0];
      shadow_gain_trim_q[{scan_word[5:0], 1'b1}] <= write_word[16+:GainW];
    end
  end

  // Shadow element positions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_element_x_q <= '0;
      shadow_element_x_frac_q <= '0;
    end else if (scan_write && select_element_x) begin
      shadow_element_x_q[scan_word[ElementW-1:0]] <= write_word[CoordW-1:0];
      shadow_element_x_frac_q[scan_word[ElementW-1:0]] <= write_word[CoordFracLsb+:CoordFracW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_element_z_q <= '0;
      shadow_element_z_frac_q <= '0;
    end else if (scan_write && select_element_z) begin
      shadow_element_z_q[scan_word[ElementW-1:0]] <= write_word[CoordW-1:0];
      shadow_element_z_frac_q[scan_word[ElementW-1:0]] <= write_word[CoordFracLsb+:CoordFracW];
    end
  end

  // Shadow scan table, reserved bits held at zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_scan_q <= '0;
    end else if (scan_write && select_scan_table) begin
      if (scan_word[0]) begin
        shadow_scan_q[scan_word[ScanIndexW:1]].pri <= write_word[PriW-1:0];
        shadow_scan_q[scan_word[ScanIndexW:1]].tx_angle <= write_word[24:16];
      end else begin
        shadow_scan_q[scan_word[ScanIndexW:1]].beam_count_m1 <= write_word[1:0];
        shadow_scan_q[scan_word[ScanIndexW:1]].mla_spacing <= write_word[9:2];
        shadow_scan_q[scan_word[ScanIndexW:1]].depth <= write_word[21:10];
        shadow_scan_q[scan_word[ScanIndexW:1]].pattern_sel <= write_word[23:22];
      end
    end
  end

  // Copy every shadow register into the active copy at a swap
  always_comb begin
    for (int p = 0; p < NumPatterns; p++) begin
      shadow_pattern_valid[p] = shadow_pattern_q[p].length != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_scalar_q <= ScanScalarReset;
      active_pattern_q <= '0;
      active_pattern_valid_q <= '0;
      active_scan_q <= '0;
    end else if (seq_regs_swap_apply_q) begin
      active_scalar_q <= shadow_scalar_q;
      active_pattern_q <= shadow_pattern_q;
      active_pattern_valid_q <= shadow_pattern_valid;
      active_scan_q <= shadow_scan_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumElements; s++) begin
        active_channel_map_q[s] <= ElementW'(s);
      end
      active_dead_mask_q <= '0;
      active_gain_trim_q <= {NumElements{GainW'(12'h400)}};
    end else if (seq_regs_swap_apply_q) begin
      active_channel_map_q <= shadow_channel_map_q;
      active_dead_mask_q   <= shadow_dead_mask_q;
      active_gain_trim_q   <= shadow_gain_trim_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_element_x_q <= '0;
      active_element_x_frac_q <= '0;
    end else if (seq_regs_swap_apply_q) begin
      active_element_x_q <= shadow_element_x_q;
      active_element_x_frac_q <= shadow_element_x_frac_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_element_z_q <= '0;
      active_element_z_frac_q <= '0;
    end else if (seq_regs_swap_apply_q) begin
      active_element_z_q <= shadow_element_z_q;
      active_element_z_frac_q <= shadow_element_z_frac_q;
    end
  end

  // Publish the active copy
  always_comb begin
    regs_all_cfg_q.firing_count = active_scalar_q.firing_count;
    regs_all_cfg_q.array_type = active_scalar_q.array_type;
    regs_all_cfg_q.element_last = active_scalar_q.element_last;
    regs_all_cfg_q.curve_radius = active_scalar_q.curve_radius;
    regs_all_cfg_q.element_x = active_element_x_q;
    regs_all_cfg_q.element_z = active_element_z_q;
    regs_all_cfg_q.element_x_frac = active_element_x_frac_q;
    regs_all_cfg_q.element_z_frac = active_element_z_frac_q;
    regs_all_cfg_q.channel_map = active_channel_map_q;
    regs_all_cfg_q.dead_mask = active_dead_mask_q;
    regs_all_cfg_q.nco_step = active_scalar_q.nco_step;
    regs_all_cfg_q.dc_shift = active_scalar_q.dc_shift;
    regs_all_cfg_q.gain_trim = active_gain_trim_q;
    regs_all_cfg_q.fnumber = active_scalar_q.fnumber;
    regs_all_cfg_q.window = active_scalar_q.window;
    regs_all_cfg_q.tukey_taper = active_scalar_q.tukey_taper;
    regs_all_cfg_q.cos_limit = active_scalar_q.cos_limit;
    regs_all_cfg_q.read_lag = active_scalar_q.read_lag;
    regs_all_cfg_q.sys_offset = active_scalar_q.sys_offset;
    regs_all_cfg_q.decim_log2 = active_scalar_q.decim_log2;
    regs_all_cfg_q.out_gain = active_scalar_q.out_gain;
    regs_all_cfg_q.tx_aperture = active_scalar_q.tx_aperture;
    regs_all_cfg_q.pattern_valid = active_pattern_valid_q;
    regs_all_cfg_q.pattern = active_pattern_q;
    regs_all_cfg_q.scan = active_scan_q;
  end

endmodule
