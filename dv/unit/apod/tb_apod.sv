// Apodization unit testbench wrapper

module tb_apod
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned Beams = NumBeams
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic           [            1:0]                 array_type,
    input  logic           [     CurveW-1:0]                 curve_radius,
    input  logic           [            7:0]                 fnumber,
    input  logic           [            1:0]                 window,
    input  logic           [            7:0]                 tukey_taper,
    input  logic           [           15:0]                 cos_limit,
    input  logic           [NumElements-1:0][    CoordW-1:0] element_x,
    input  logic           [NumElements-1:0][    CoordW-1:0] element_z,
    input  logic           [NumElements-1:0][CoordFracW-1:0] element_x_frac,
    input  logic           [NumElements-1:0][CoordFracW-1:0] element_z_frac,
    input  logic           [NumElements-1:0][  ElementW-1:0] channel_map,
    input  logic           [NumElements-1:0]                 dead_mask,
    input  pair_t          [      Lanes-1:0]                 pair_in,
    input  beam_geom_t                                       beam_in,
    output weighted_pair_t [      Lanes-1:0]                 pair_out
);

  cfg_t cfg;

  // Assemble the configuration, other fields zero
  always_comb begin
    cfg                = cfg_t'(0);
    cfg.array_type     = array_type_e'(array_type);
    cfg.curve_radius   = curve_radius;
    cfg.fnumber        = fnumber;
    cfg.window         = window_e'(window);
    cfg.tukey_taper    = tukey_taper;
    cfg.cos_limit      = cos_limit;
    cfg.element_x      = element_x;
    cfg.element_z      = element_z;
    cfg.element_x_frac = element_x_frac;
    cfg.element_z_frac = element_z_frac;
    cfg.channel_map    = channel_map;
    cfg.dead_mask      = dead_mask;
  end

  jbf_apod #(
      .Lanes   (Lanes),
      .Channels(Channels),
      .Beams   (Beams)
  ) u_apod (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_apod_cfg_q  (apod_cfg(cfg)),
      .delay_apod_pair_q(pair_in),
      .delay_apod_beam_q(beam_in),
      .apod_echo_pair_q (pair_out)
  );

endmodule
