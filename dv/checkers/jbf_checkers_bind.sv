// Checker bindings

bind jbf_sum jbf_retire_checker #(
    .Lanes   (Lanes),
    .Channels(Channels),
    .Beams   (Beams)
) u_retire_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .echo_sum_pair_q  (echo_sum_pair_q),
    .sum_post_sample_q(sum_post_sample_q)
);

bind jbf_top jbf_geometry_checker #(
    .Lanes   (Lanes),
    .Channels(Channels),
    .Beams   (Beams)
) u_geometry_checker (
    .clk                    (clk),
    .rst_n                  (core_rst_n),
    .regs_all_cfg_q         (cfg_q),
    .seq_all_fire_q         (seq_all_fire_q),
    .seq_all_line_q         (seq_all_line_q),
    .seq_all_abort_q        (seq_all_abort_q),
    .tx_delay_t0_q          (tx_delay_t0_q),
    .demod_delay_nco_phase_q(demod_delay_nco_phase_q),
    .delay_apod_pair_q      (delay_apod_pair_q),
    .apod_echo_pair_q       (apod_echo_pair_q)
);
