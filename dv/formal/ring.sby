[tasks]
bmc short bounded
late_bmc late bounded
late_cover late reach

[options]
bounded: mode bmc
bounded: depth 52
reach: mode cover
reach: depth 52

[engines]
bounded: abc bmc3
reach: smtbmc yices

[script]
short: read_slang --top jbf_formal_ring -G PairLatency=3 -f files.f
late: read_slang --top jbf_formal_ring -G PairLatency=9 -f files.f
prep -top jbf_formal_ring

[file files.f]
jbf_pkg.sv
jbf_filter_pkg.sv
jbf_sincos_pkg.sv
jbf_formal_afifo.sv
jbf_formal_ram.sv
jbf_formal_demod_lane.sv
jbf_afe.sv
jbf_afe_lane.sv
jbf_demod.sv
jbf_demod_nco.sv
jbf_sincos.sv
jbf_echo.sv
jbf_echo_lane.sv
jbf_formal_ring.sv

[files]
../../rtl/jbf_pkg.sv
../../rtl/jbf_filter_pkg.sv
../../rtl/jbf_sincos_pkg.sv
../../rtl/jbf_afe.sv
../../rtl/jbf_afe_lane.sv
../../rtl/jbf_demod.sv
../../rtl/jbf_demod_nco.sv
../../rtl/jbf_sincos.sv
../../rtl/jbf_echo.sv
../../rtl/jbf_echo_lane.sv
jbf_formal_afifo.sv
jbf_formal_ram.sv
jbf_formal_demod_lane.sv
jbf_formal_ring.sv
