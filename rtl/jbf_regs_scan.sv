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
    input  logic [ApbDataW-1:0] write_data,
    input  logic [ApbDataW-1:0] write_mask,
    output logic [ApbDataW-1:0] scan_read_word,

    input  logic seq_regs_swap_apply_q,
    output cfg_t regs_all_cfg_q
);

  // Element positions in banks of equal size, one layout for all four
  localparam int unsigned PositionBanks = 2;
  localparam int unsigned BankElements = NumElements / PositionBanks;
  localparam int unsigned BankIndexW = $clog2(BankElements);

  // Read words, zero unless selected
  logic [ApbDataW-1:0] setting_read_word;
  logic [ApbDataW-1:0] table_read_word;
  logic [ApbDataW-1:0] channel_read_word;
  logic [ApbDataW-1:0] gain_read_word;
  logic [PositionBanks-1:0][ApbDataW-1:0] element_x_read_word;
  logic [PositionBanks-1:0][ApbDataW-1:0] element_z_read_word;

  // Active element positions by bank
  logic [PositionBanks-1:0][BankElements-1:0][CoordW-1:0] element_x_q;
  logic [PositionBanks-1:0][BankElements-1:0][CoordW-1:0] element_z_q;
  logic [PositionBanks-1:0][BankElements-1:0][CoordFracW-1:0] element_x_frac_q;
  logic [PositionBanks-1:0][BankElements-1:0][CoordFracW-1:0] element_z_frac_q;

  // Scalars and pulse patterns
  jbf_regs_setting u_setting (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .scan_write            (scan_write),
      .select_scalar         (select_scalar),
      .select_pattern        (select_pattern),
      .scan_word             (scan_word[5:0]),
      .write_data            (write_data),
      .write_mask            (write_mask),
      .scan_read_word        (setting_read_word),
      .seq_regs_swap_apply_q (seq_regs_swap_apply_q),
      .active_firing_count_q (regs_all_cfg_q.firing_count),
      .active_array_type_q   (regs_all_cfg_q.array_type),
      .active_element_last_q (regs_all_cfg_q.element_last),
      .active_curve_radius_q (regs_all_cfg_q.curve_radius),
      .active_nco_step_q     (regs_all_cfg_q.nco_step),
      .active_dc_shift_q     (regs_all_cfg_q.dc_shift),
      .active_fnumber_q      (regs_all_cfg_q.fnumber),
      .active_window_q       (regs_all_cfg_q.window),
      .active_tukey_taper_q  (regs_all_cfg_q.tukey_taper),
      .active_cos_limit_q    (regs_all_cfg_q.cos_limit),
      .active_read_lag_q     (regs_all_cfg_q.read_lag),
      .active_sys_offset_q   (regs_all_cfg_q.sys_offset),
      .active_decim_log2_q   (regs_all_cfg_q.decim_log2),
      .active_out_gain_q     (regs_all_cfg_q.out_gain),
      .active_out_wide_q     (regs_all_cfg_q.out_wide),
      .active_tx_aperture_q  (regs_all_cfg_q.tx_aperture),
      .active_pattern_q      (regs_all_cfg_q.pattern),
      .active_pattern_valid_q(regs_all_cfg_q.pattern_valid)
  );

  // Scan table
  jbf_regs_table u_table (
      .clk                  (clk),
      .rst_n                (rst_n),
      .scan_write           (scan_write),
      .select_scan_table    (select_scan_table),
      .scan_word            (scan_word[ScanIndexW:0]),
      .write_data           (write_data),
      .write_mask           (write_mask),
      .scan_read_word       (table_read_word),
      .seq_regs_swap_apply_q(seq_regs_swap_apply_q),
      .active_scan_q        (regs_all_cfg_q.scan)
  );

  // Channel map and dead mask
  jbf_regs_channel u_channel (
      .clk                  (clk),
      .rst_n                (rst_n),
      .scan_write           (scan_write),
      .select_chan_map      (select_chan_map),
      .select_dead_mask     (select_dead_mask),
      .scan_word            (scan_word[4:0]),
      .write_data           (write_data),
      .write_mask           (write_mask),
      .scan_read_word       (channel_read_word),
      .seq_regs_swap_apply_q(seq_regs_swap_apply_q),
      .active_channel_map_q (regs_all_cfg_q.channel_map),
      .active_dead_mask_q   (regs_all_cfg_q.dead_mask)
  );

  // Gain trim
  jbf_regs_gain u_gain (
      .clk                  (clk),
      .rst_n                (rst_n),
      .scan_write           (scan_write),
      .select_gain_trim     (select_gain_trim),
      .scan_word            (scan_word[5:0]),
      .write_data           (write_data),
      .write_mask           (write_mask),
      .scan_read_word       (gain_read_word),
      .seq_regs_swap_apply_q(seq_regs_swap_apply_q),
      .active_gain_trim_q   (regs_all_cfg_q.gain_trim)
  );

  // Element positions, each coordinate in two banks
  for (genvar b = 0; b < PositionBanks; b++) begin : g_bank
    logic bank_hit;

    assign bank_hit = scan_word[ElementW-1:BankIndexW] == (ElementW - BankIndexW)'(b);

    jbf_regs_position #(
        .Elements(BankElements)
    ) u_element_x (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .scan_write            (scan_write),
        .select_position       (select_element_x && bank_hit),
        .scan_word             (scan_word[BankIndexW-1:0]),
        .write_data            (write_data),
        .write_mask            (write_mask),
        .scan_read_word        (element_x_read_word[b]),
        .seq_regs_swap_apply_q (seq_regs_swap_apply_q),
        .active_position_q     (element_x_q[b]),
        .active_position_frac_q(element_x_frac_q[b])
    );

    jbf_regs_position #(
        .Elements(BankElements)
    ) u_element_z (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .scan_write            (scan_write),
        .select_position       (select_element_z && bank_hit),
        .scan_word             (scan_word[BankIndexW-1:0]),
        .write_data            (write_data),
        .write_mask            (write_mask),
        .scan_read_word        (element_z_read_word[b]),
        .seq_regs_swap_apply_q (seq_regs_swap_apply_q),
        .active_position_q     (element_z_q[b]),
        .active_position_frac_q(element_z_frac_q[b])
    );
  end

  assign regs_all_cfg_q.element_x = element_x_q;
  assign regs_all_cfg_q.element_z = element_z_q;
  assign regs_all_cfg_q.element_x_frac = element_x_frac_q;
  assign regs_all_cfg_q.element_z_frac = element_z_frac_q;

  // Combine the read words, of which at most one is selected
  always_comb begin
    scan_read_word = setting_read_word | table_read_word | channel_read_word | gain_read_word;
    for (int b = 0; b < PositionBanks; b++) begin
      scan_read_word = scan_read_word | element_x_read_word[b] | element_z_read_word[b];
    end
  end

endmodule
