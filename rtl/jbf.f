// RTL sources of every build, packages first

// Packages
rtl/jbf_pkg.sv
rtl/jbf_delay_pkg.sv
rtl/jbf_filter_pkg.sv
rtl/jbf_demod_pkg.sv
rtl/jbf_interp_pkg.sv
rtl/jbf_nudge_pkg.sv
rtl/jbf_sincos_pkg.sv
rtl/jbf_window_pkg.sv

// Wrappers
rtl/jbf_ram_sp.sv
rtl/jbf_sync.sv
rtl/jbf_rst_sync.sv
rtl/jbf_afifo.sv

// Units
rtl/jbf_afe.sv
rtl/jbf_afe_lane.sv
rtl/jbf_apod.sv
rtl/jbf_apod_lane.sv
rtl/jbf_delay.sv
rtl/jbf_delay_angle.sv
rtl/jbf_delay_beam.sv
rtl/jbf_delay_bound.sv
rtl/jbf_delay_bound_feed.sv
rtl/jbf_delay_bound_slot.sv
rtl/jbf_delay_bound_beam.sv
rtl/jbf_delay_capture.sv
rtl/jbf_delay_distance.sv
rtl/jbf_delay_divide.sv
rtl/jbf_delay_lane.sv
rtl/jbf_delay_load.sv
rtl/jbf_delay_mult.sv
rtl/jbf_delay_nudge.sv
rtl/jbf_delay_setup.sv
rtl/jbf_delay_share.sv
rtl/jbf_delay_turn.sv
rtl/jbf_demod.sv
rtl/jbf_demod_hb1.sv
rtl/jbf_demod_hb2_line.sv
rtl/jbf_demod_hb2_mac.sv
rtl/jbf_demod_lane.sv
rtl/jbf_demod_mix.sv
rtl/jbf_demod_nco.sv
rtl/jbf_demod_trim.sv
rtl/jbf_echo.sv
rtl/jbf_echo_lane.sv
rtl/jbf_out.sv
rtl/jbf_post.sv
rtl/jbf_post_beam.sv
rtl/jbf_post_gain.sv
rtl/jbf_post_mac.sv
rtl/jbf_recip.sv
rtl/jbf_regs.sv
rtl/jbf_regs_channel.sv
rtl/jbf_regs_fire.sv
rtl/jbf_regs_gain.sv
rtl/jbf_regs_position.sv
rtl/jbf_regs_scan.sv
rtl/jbf_regs_setting.sv
rtl/jbf_regs_table.sv
rtl/jbf_seq.sv
rtl/jbf_sincos.sv
rtl/jbf_sqrt.sv
rtl/jbf_sum.sv
rtl/jbf_sum_coef.sv
rtl/jbf_sum_interp.sv
rtl/jbf_sum_lane.sv
rtl/jbf_sum_rotate.sv
rtl/jbf_sum_term.sv
rtl/jbf_top.sv
rtl/jbf_tx.sv
rtl/jbf_tx_mul.sv
rtl/jbf_tx_order.sv
rtl/jbf_tx_prep.sv
rtl/jbf_tx_pulse.sv
rtl/jbf_tx_pulse_group.sv

// Checkers, bound into the units; lint and simulation only
rtl/jbf_afe_checker.sv
rtl/jbf_afifo_checker.sv
rtl/jbf_apod_checker.sv
rtl/jbf_delay_checker.sv
rtl/jbf_delay_bound_checker.sv
rtl/jbf_delay_lane_checker.sv
rtl/jbf_delay_nudge_checker.sv
rtl/jbf_delay_setup_checker.sv
rtl/jbf_demod_checker.sv
rtl/jbf_echo_checker.sv
rtl/jbf_out_checker.sv
rtl/jbf_post_checker.sv
rtl/jbf_post_mac_checker.sv
rtl/jbf_regs_checker.sv
rtl/jbf_seq_checker.sv
rtl/jbf_sum_checker.sv
rtl/jbf_tx_checker.sv
