// Scalar scan registers and pulse patterns

module jbf_regs_setting
  import jbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                scan_write,
    input  logic                select_scalar,
    input  logic                select_pattern,
    input  logic [         5:0] scan_word,
    input  logic [ApbDataW-1:0] write_data,
    input  logic [ApbDataW-1:0] write_mask,
    output logic [ApbDataW-1:0] scan_read_word,

    // Active copy
    input  logic                          seq_regs_swap_apply_q,
    output logic        [ FiringIndexW:0] active_firing_count_q,
    output array_type_e                   active_array_type_q,
    output logic        [   ElementW-1:0] active_element_last_q,
    output logic        [     CurveW-1:0] active_curve_radius_q,
    output logic        [     PhaseW-1:0] active_nco_step_q,
    output logic        [            3:0] active_dc_shift_q,
    output logic        [            7:0] active_fnumber_q,
    output window_e                       active_window_q,
    output logic        [            7:0] active_tukey_taper_q,
    output logic        [           15:0] active_cos_limit_q,
    output logic        [       LagW-1:0] active_read_lag_q,
    output logic        [     DelayW-1:0] active_sys_offset_q,
    output logic        [            1:0] active_decim_log2_q,
    output logic        [           15:0] active_out_gain_q,
    output logic                          active_out_wide_q,
    output logic        [     CoordW-1:0] active_tx_aperture_q,
    output pattern_t    [NumPatterns-1:0] active_pattern_q,
    output logic        [NumPatterns-1:0] active_pattern_valid_q
);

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
    logic out_wide;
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
      out_wide: 1'b0,
      tx_aperture: '0
  };

  scan_scalar_t shadow_scalar_q;
  scan_scalar_t active_scalar_q;
  pattern_t [NumPatterns-1:0] shadow_pattern_q;
  logic [NumPatterns-1:0] shadow_pattern_valid;
  logic [ApbDataW-1:0] write_word;

  // Read the shadow copy
  always_comb begin
    logic [1:0] pattern;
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
          scan_read_word[1:0] = shadow_scalar_q.decim_log2;
          scan_read_word[8] = shadow_scalar_q.out_wide;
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
    end
  end

  // Merge byte strobes into the addressed word
  assign write_word = (scan_read_word & ~write_mask) | (write_data & write_mask);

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
          shadow_scalar_q.out_wide   <= write_word[8];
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

  // Flag every pattern of nonzero length
  always_comb begin
    for (int p = 0; p < NumPatterns; p++) begin
      shadow_pattern_valid[p] = shadow_pattern_q[p].length != '0;
    end
  end

  // Copy into the active copy at a swap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_scalar_q <= ScanScalarReset;
      active_pattern_q <= '0;
      active_pattern_valid_q <= '0;
    end else if (seq_regs_swap_apply_q) begin
      active_scalar_q <= shadow_scalar_q;
      active_pattern_q <= shadow_pattern_q;
      active_pattern_valid_q <= shadow_pattern_valid;
    end
  end

  // Publish the active scalars
  assign active_firing_count_q = active_scalar_q.firing_count;
  assign active_array_type_q = active_scalar_q.array_type;
  assign active_element_last_q = active_scalar_q.element_last;
  assign active_curve_radius_q = active_scalar_q.curve_radius;
  assign active_nco_step_q = active_scalar_q.nco_step;
  assign active_dc_shift_q = active_scalar_q.dc_shift;
  assign active_fnumber_q = active_scalar_q.fnumber;
  assign active_window_q = active_scalar_q.window;
  assign active_tukey_taper_q = active_scalar_q.tukey_taper;
  assign active_cos_limit_q = active_scalar_q.cos_limit;
  assign active_read_lag_q = active_scalar_q.read_lag;
  assign active_sys_offset_q = active_scalar_q.sys_offset;
  assign active_decim_log2_q = active_scalar_q.decim_log2;
  assign active_out_gain_q = active_scalar_q.out_gain;
  assign active_out_wide_q = active_scalar_q.out_wide;
  assign active_tx_aperture_q = active_scalar_q.tx_aperture;

endmodule
