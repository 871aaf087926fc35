// Juterbog-BF shared definitions

package jbf_pkg;

  // Build sizes
  localparam int unsigned NumLanes = 8;
  localparam int unsigned LaneChannels = 16;
  localparam int unsigned NumBeams = 4;
  localparam int unsigned NumElements = 128;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned RoundCycles = 64;

  localparam int unsigned LaneW = 3;
  localparam int unsigned ChannelW = 4;
  localparam int unsigned BeamW = 2;
  localparam int unsigned ElementW = 7;
  localparam int unsigned SlotW = 2;
  localparam int unsigned RoundCycleW = 6;

  // Front-end data
  localparam int unsigned SampleW = 14;
  localparam int unsigned FrameIndexW = 8;
  localparam int unsigned AfeFifoFrames = 8;

  // Baseband and echo ring
  localparam int unsigned IqW = 16;
  localparam int unsigned RingDepth = 256;
  localparam int unsigned RingIndexW = 16;
  localparam int unsigned RoundW = 16;
  localparam int unsigned TapCount = 4;

  // Geometry: fine unit is 1/128 of the one-way travel time of one RF sample
  localparam int unsigned FineFracW = 7;
  localparam int unsigned CoordW = 21;
  localparam int unsigned CoordFracW = 6;
  // The centre fraction reaches +32 when the whole centre rounds down
  localparam int unsigned CenterFracW = CoordFracW + 1;
  localparam int unsigned CoordFracLsb = 24;
  localparam int unsigned RangeW = 21;
  localparam int unsigned DelayW = 24;
  localparam int unsigned CurveW = 24;
  localparam int unsigned FracW = 14;
  localparam int unsigned PhaseW = 16;
  localparam int unsigned WeightW = 16;
  localparam int unsigned GainW = 12;
  localparam int unsigned SqrtInW = 44;
  localparam int unsigned SqrtOutW = 22;
  localparam int unsigned SqrtTagW = 10;

  // Control
  localparam int unsigned FiringIndexW = 10;
  localparam int unsigned FiringEntries = 1024;
  localparam int unsigned ScanEntries = 16;
  localparam int unsigned ScanIndexW = 4;
  localparam int unsigned FrameCountW = 16;
  localparam int unsigned LineCountW = 12;
  localparam int unsigned DepthW = 12;
  localparam int unsigned PriW = 16;
  localparam int unsigned LagW = 12;
  localparam int unsigned NumPatterns = 4;
  localparam int unsigned PatternSteps = 32;
  localparam int unsigned HalfCycleW = 10;
  localparam int unsigned TxDelayW = 16;

  // Bus widths
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned AxisDataW = 64;
  localparam int unsigned AxisUserW = 2;
  localparam int unsigned OutFifoDepth = 64;

  // Output samples: the wide format keeps 16 fraction bits below the 16-bit LSB
  localparam int unsigned OutWideW = 32;
  localparam int unsigned OutWideFracW = 16;

  typedef enum logic [1:0] {
    ArrayLinear = 2'd0,
    ArrayCurved = 2'd1,
    ArrayPhased = 2'd2
  } array_type_e;

  typedef enum logic [1:0] {
    TxFocused = 2'd0,
    TxPlane = 2'd1,
    TxDiverging = 2'd2
  } tx_mode_e;

  typedef enum logic [1:0] {
    WindowRect  = 2'd0,
    WindowHann  = 2'd1,
    WindowTukey = 2'd2
  } window_e;

  typedef enum logic [1:0] {
    LevelOff = 2'd0,
    LevelPositive = 2'd1,
    LevelNegative = 2'd2
  } pulse_level_e;

  // Firing table entry, one 32-bit word
  typedef struct packed {
    logic [6:0] focus;
    logic signed [8:0] angle;
    logic signed [9:0] origin;
    logic [ScanIndexW-1:0] scan_index;
    tx_mode_e mode;
  } firing_entry_t;

  // Scan table entry, two 32-bit words
  typedef struct packed {
    logic [6:0] reserved_hi;
    logic signed [8:0] tx_angle;
    logic [PriW-1:0] pri;
    logic [7:0] reserved_lo;
    logic [1:0] pattern_sel;
    logic [DepthW-1:0] depth;
    logic [7:0] mla_spacing;
    logic [1:0] beam_count_m1;
  } scan_entry_t;

  // Pulse pattern
  typedef struct packed {
    logic [PatternSteps-1:0][1:0] levels;
    logic [5:0] length;
    logic [HalfCycleW-1:0] half_cycle;
    logic [15:0] centroid;
  } pattern_t;

  // Active scan registers as seen by the datapath
  typedef struct packed {
    logic [FiringIndexW:0] firing_count;
    array_type_e array_type;
    logic [ElementW-1:0] element_last;
    logic [CurveW-1:0] curve_radius;
    logic [NumElements-1:0][CoordW-1:0] element_x;
    logic [NumElements-1:0][CoordW-1:0] element_z;
    logic [NumElements-1:0][CoordFracW-1:0] element_x_frac;
    logic [NumElements-1:0][CoordFracW-1:0] element_z_frac;
    logic [NumElements-1:0][ElementW-1:0] channel_map;
    logic [NumElements-1:0] dead_mask;
    logic [PhaseW-1:0] nco_step;
    logic [3:0] dc_shift;
    logic [NumElements-1:0][GainW-1:0] gain_trim;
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
    logic [NumPatterns-1:0] pattern_valid;
    pattern_t [NumPatterns-1:0] pattern;
    scan_entry_t [ScanEntries-1:0] scan;
  } cfg_t;

  // Configuration view of each unit, the fields it reads in cfg_t order
  typedef struct packed {
    logic [FiringIndexW:0] firing_count;
    logic [1:0] decim_log2;
    logic [NumPatterns-1:0] pattern_valid;
    scan_entry_t [ScanEntries-1:0] scan;
  } seq_cfg_t;

  typedef struct packed {
    array_type_e array_type;
    logic [ElementW-1:0] element_last;
    logic [CurveW-1:0] curve_radius;
    logic [NumElements-1:0][CoordW-1:0] element_x;
    logic [NumElements-1:0][CoordW-1:0] element_z;
    logic [NumElements-1:0] dead_mask;
    logic [CoordW-1:0] tx_aperture;
    logic [NumPatterns-1:0] pattern_valid;
    pattern_t [NumPatterns-1:0] pattern;
  } tx_cfg_t;

  typedef struct packed {
    logic [NumElements-1:0][ElementW-1:0] channel_map;
    logic [NumElements-1:0] dead_mask;
  } afe_cfg_t;

  typedef struct packed {
    logic [PhaseW-1:0] nco_step;
    logic [3:0] dc_shift;
    logic [NumElements-1:0][GainW-1:0] gain_trim;
  } demod_cfg_t;

  typedef struct packed {
    array_type_e array_type;
    logic [ElementW-1:0] element_last;
    logic [CurveW-1:0] curve_radius;
    logic [NumElements-1:0][CoordW-1:0] element_x;
    logic [NumElements-1:0][CoordW-1:0] element_z;
    logic [NumElements-1:0][CoordFracW-1:0] element_x_frac;
    logic [NumElements-1:0][CoordFracW-1:0] element_z_frac;
    logic [NumElements-1:0][ElementW-1:0] channel_map;
    logic [PhaseW-1:0] nco_step;
    logic [7:0] fnumber;
    logic [LagW-1:0] read_lag;
    logic [DelayW-1:0] sys_offset;
    logic [1:0] decim_log2;
    logic [15:0] cos_limit;
  } delay_cfg_t;

  typedef struct packed {
    array_type_e array_type;
    logic [CurveW-1:0] curve_radius;
    logic [NumElements-1:0][CoordW-1:0] element_x;
    logic [NumElements-1:0][CoordW-1:0] element_z;
    logic [NumElements-1:0][CoordFracW-1:0] element_x_frac;
    logic [NumElements-1:0][ElementW-1:0] channel_map;
    logic [NumElements-1:0] dead_mask;
    logic [7:0] fnumber;
    window_e window;
    logic [7:0] tukey_taper;
    logic [15:0] cos_limit;
  } apod_cfg_t;

  typedef struct packed {
    logic [1:0]  decim_log2;
    logic [15:0] out_gain;
    logic        out_wide;
  } post_cfg_t;

  typedef struct packed {
    logic [1:0] decim_log2;
    logic       out_wide;
  } out_cfg_t;

  // Slice each view out of the whole configuration, which each reads only in part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seq_cfg_t seq_cfg(cfg_t cfg);
    seq_cfg_t view;
    view.firing_count = cfg.firing_count;
    view.decim_log2 = cfg.decim_log2;
    view.pattern_valid = cfg.pattern_valid;
    view.scan = cfg.scan;
    return view;
  endfunction

  function automatic tx_cfg_t tx_cfg(cfg_t cfg);
    tx_cfg_t view;
    view.array_type = cfg.array_type;
    view.element_last = cfg.element_last;
    view.curve_radius = cfg.curve_radius;
    view.element_x = cfg.element_x;
    view.element_z = cfg.element_z;
    view.dead_mask = cfg.dead_mask;
    view.tx_aperture = cfg.tx_aperture;
    view.pattern_valid = cfg.pattern_valid;
    view.pattern = cfg.pattern;
    return view;
  endfunction

  function automatic afe_cfg_t afe_cfg(cfg_t cfg);
    afe_cfg_t view;
    view.channel_map = cfg.channel_map;
    view.dead_mask   = cfg.dead_mask;
    return view;
  endfunction

  function automatic demod_cfg_t demod_cfg(cfg_t cfg);
    demod_cfg_t view;
    view.nco_step  = cfg.nco_step;
    view.dc_shift  = cfg.dc_shift;
    view.gain_trim = cfg.gain_trim;
    return view;
  endfunction

  function automatic delay_cfg_t delay_cfg(cfg_t cfg);
    delay_cfg_t view;
    view.array_type = cfg.array_type;
    view.element_last = cfg.element_last;
    view.curve_radius = cfg.curve_radius;
    view.element_x = cfg.element_x;
    view.element_z = cfg.element_z;
    view.element_x_frac = cfg.element_x_frac;
    view.element_z_frac = cfg.element_z_frac;
    view.channel_map = cfg.channel_map;
    view.nco_step = cfg.nco_step;
    view.fnumber = cfg.fnumber;
    view.read_lag = cfg.read_lag;
    view.sys_offset = cfg.sys_offset;
    view.decim_log2 = cfg.decim_log2;
    view.cos_limit = cfg.cos_limit;
    return view;
  endfunction

  function automatic apod_cfg_t apod_cfg(cfg_t cfg);
    apod_cfg_t view;
    view.array_type = cfg.array_type;
    view.curve_radius = cfg.curve_radius;
    view.element_x = cfg.element_x;
    view.element_z = cfg.element_z;
    view.element_x_frac = cfg.element_x_frac;
    view.channel_map = cfg.channel_map;
    view.dead_mask = cfg.dead_mask;
    view.fnumber = cfg.fnumber;
    view.window = cfg.window;
    view.tukey_taper = cfg.tukey_taper;
    view.cos_limit = cfg.cos_limit;
    return view;
  endfunction

  function automatic post_cfg_t post_cfg(cfg_t cfg);
    post_cfg_t view;
    view.decim_log2 = cfg.decim_log2;
    view.out_gain   = cfg.out_gain;
    view.out_wide   = cfg.out_wide;
    return view;
  endfunction

  function automatic out_cfg_t out_cfg(cfg_t cfg);
    out_cfg_t view;
    view.decim_log2 = cfg.decim_log2;
    view.out_wide   = cfg.out_wide;
    return view;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Direct control, not shadowed
  typedef struct packed {
    logic run;
    logic freeze;
    logic trig_ext;
    logic [NumLanes-1:0] lane_enable;
    logic single_pulse;
    logic abort_pulse;
    logic reacquire_pulse;
  } ctrl_t;

  // Round schedule broadcast by jbf_afe
  typedef struct packed {
    logic run;
    logic [RoundCycleW-1:0] cycle;
    logic [RoundW-1:0] round;
  } sched_t;

  // One line as fired by jbf_seq
  typedef struct packed {
    logic [FrameCountW-1:0] frame_index;
    logic [FiringIndexW-1:0] firing_index;
    logic [LineCountW-1:0] first_beam;
    logic [RoundW-1:0] fire_round;
    firing_entry_t firing;
    scan_entry_t scan;
  } line_desc_t;

  // Front-end sample into the demodulator, one channel per cycle per lane
  typedef struct packed {
    logic valid;
    logic zeroed;
    logic [ChannelW-1:0] channel;
    logic signed [SampleW-1:0] sample;
  } afe_sample_t;

  // Baseband write into the echo ring
  typedef struct packed {
    logic valid;
    logic [ChannelW-1:0] channel;
    logic [RingIndexW-1:0] index;
    logic signed [IqW-1:0] i;
    logic signed [IqW-1:0] q;
  } echo_write_t;

  typedef enum logic [1:0] {
    PairIdle  = 2'd0,
    PairData  = 2'd1,
    PairAbort = 2'd2
  } pair_kind_e;

  // Channel-beam pair from jbf_delay
  typedef struct packed {
    pair_kind_e kind;
    logic [BeamW-1:0] beam;
    logic [ChannelW-1:0] channel;
    logic [DepthW-1:0] sample;
    logic sample_first;
    logic sample_last;
    logic [RingIndexW-1:0] window_index;
    logic [TapCount-1:0] tap_before_start;
    logic [FracW-1:0] fraction;
    logic [PhaseW-1:0] phase;
    logic [RangeW-1:0] range;
  } pair_t;

  // Pair with its apodization weight
  typedef struct packed {
    pair_t pair;
    logic in_aperture;
    logic dead;
    logic [WeightW-1:0] weight;
  } weighted_pair_t;

  typedef struct packed {
    logic signed [IqW-1:0] i;
    logic signed [IqW-1:0] q;
  } iq_t;

  // Pair with its four-sample window from the echo ring
  typedef struct packed {
    weighted_pair_t wpair;
    logic out_of_window;
    iq_t [TapCount-1:0] taps;
  } window_pair_t;

  // Per-beam geometry for one round, from jbf_delay to jbf_apod
  typedef struct packed {
    logic valid;
    logic [BeamW-1:0] beam;
    logic signed [CoordW-1:0] point_x;
    logic signed [CoordW-1:0] point_z;
    logic signed [CoordW-1:0] center_x;
    logic signed [CoordW-1:0] center_z;
    logic signed [CenterFracW-1:0] center_x_frac;
  } beam_geom_t;

  typedef enum logic [1:0] {
    BeamIdle  = 2'd0,
    BeamData  = 2'd1,
    BeamAbort = 2'd2
  } beam_kind_e;

  // One beamformed sample of one beam
  typedef struct packed {
    beam_kind_e kind;
    logic [BeamW-1:0] beam;
    logic sample_first;
    logic sample_last;
    logic signed [31:0] i;
    logic signed [31:0] q;
  } beam_sample_t;

  // OutEnd closes a line that has no output samples (depth >> decim_log2 == 0)
  typedef enum logic [1:0] {
    OutIdle = 2'd0,
    OutSample = 2'd1,
    OutAbort = 2'd2,
    OutEnd = 2'd3
  } out_kind_e;

  // Output sample after post filtering and gain. In the 16-bit format i and q
  // hold the 16-bit value sign-extended, in the wide format the wide value.
  typedef struct packed {
    out_kind_e kind;
    logic [BeamW-1:0] beam;
    logic sample_first;
    logic sample_last;
    logic wide;
    logic signed [OutWideW-1:0] i;
    logic signed [OutWideW-1:0] q;
  } out_sample_t;

  // Square-root unit request and response
  typedef struct packed {
    logic valid;
    logic generation;
    logic [SqrtTagW-1:0] tag;
    logic [SqrtInW-1:0] operand;
  } sqrt_req_t;

  typedef struct packed {
    logic valid;
    logic [SqrtTagW-1:0] tag;
    logic [SqrtOutW-1:0] root;
  } sqrt_rsp_t;

  // Error and status events, one-cycle pulses
  typedef struct packed {
    logic [NumLanes-1:0] mark;
    logic [NumLanes-1:0] slip;
    logic [NumLanes-1:0] missing;
    logic [NumLanes-1:0] lost;
    logic [NumLanes-1:0] overflow;
    logic [NumLanes-1:0] silent;
    logic acquired;
  } afe_event_t;

  typedef struct packed {
    logic pri_stretch;
    logic trigger_early;
    logic config_invalid;
  } seq_event_t;

  typedef struct packed {
    logic lag_range;
    logic truncated;
    logic dropped;
  } out_event_t;

  // Sticky error register bits
  localparam int unsigned ErrAcquired = 0;
  localparam int unsigned ErrSilent = 1;
  localparam int unsigned ErrOutOfWindow = 2;
  localparam int unsigned ErrTruncated = 3;
  localparam int unsigned ErrDropped = 4;
  localparam int unsigned ErrPriStretch = 5;
  localparam int unsigned ErrTriggerEarly = 6;
  localparam int unsigned ErrConfigInvalid = 7;
  localparam int unsigned ErrSaturated = 8;
  localparam int unsigned ErrLane = 9;
  localparam int unsigned ErrLagRange = 10;
  localparam int unsigned ErrClipped = 11;
  localparam int unsigned ErrBits = 12;

  // Trailer flag bits
  localparam int unsigned TrailerTruncated = 16;
  localparam int unsigned TrailerAborted = 17;
  localparam int unsigned TrailerLaneEvent = 18;
  localparam int unsigned TrailerOutOfWindow = 19;
  localparam int unsigned TrailerSaturated = 20;
  localparam int unsigned TrailerAcquired = 21;
  localparam int unsigned TrailerLagRange = 22;
  localparam int unsigned TrailerClipped = 23;
  localparam int unsigned TrailerWide = 24;

  // Header flag bits
  localparam int unsigned HeaderWide = 61;

  // TUSER encoding
  localparam logic [AxisUserW-1:0] UserSample = 2'b00;
  localparam logic [AxisUserW-1:0] UserHeader = 2'b01;
  localparam logic [AxisUserW-1:0] UserTrailer = 2'b10;

endpackage
