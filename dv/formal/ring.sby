[tasks]
write
short ring prove_ring
late ring prove_ring
full ring prove_ring
deep ring prove_ring
deep_late ring prove_ring
late_cover ring reach
deep_cover ring reach
lap_cover ring lap

[options]
write: mode prove
prove_ring: mode prove
prove_ring: depth 6
reach: mode cover
reach: depth 50
# Both lap covers are first reached at step 104. Ruling out each shorter step
# takes minutes, so only step 104 is searched.
lap: mode cover
lap: depth 105
lap: skip 104
# Write the traces with the simulator, because reading them back from
# bitwuzla takes minutes
lap: vcd_sim on

[engines]
write: abc pdr
prove_ring: smtbmc boolector
reach: smtbmc yices
lap: smtbmc bitwuzla

[script]
write: read_slang --top jbf_formal_write -f write.f
short: read_slang --top jbf_formal_ring -G PairLatency=3 -f ring.f
late: read_slang --top jbf_formal_ring -G PairLatency=9 -f ring.f
full: read_slang --top jbf_formal_ring -G PairLatency=36 -f ring.f
deep: read_slang --top jbf_formal_ring -G PairLatency=36 -G RingSamples=256 -G IndexW=16 -f ring.f
deep_late: read_slang --top jbf_formal_ring -G PairLatency=9 -G RingSamples=256 -G IndexW=16 -f ring.f
late_cover: read_slang --top jbf_formal_ring -G PairLatency=9 -f ring.f
deep_cover: read_slang --top jbf_formal_ring -G PairLatency=9 -G RingSamples=256 -G IndexW=16 -f ring.f
lap_cover: read_slang --top jbf_formal_ring -G Lanes=1 -G PairLatency=9 -G LapCovers=1 -f ring.f
write: prep -top jbf_formal_write
ring: prep -top jbf_formal_ring

[file write.f]
jbf_pkg.sv
jbf_filter_pkg.sv
jbf_sincos_pkg.sv
jbf_formal_demod_lane.sv
jbf_demod.sv
jbf_demod_nco.sv
jbf_sincos.sv
jbf_formal_sched.sv
jbf_formal_write.sv

[file ring.f]
jbf_pkg.sv
jbf_formal_ram.sv
jbf_echo.sv
jbf_echo_lane.sv
jbf_formal_sched.sv
jbf_formal_ring.sv

[files]
../../rtl/jbf_pkg.sv
../../rtl/jbf_filter_pkg.sv
../../rtl/jbf_sincos_pkg.sv
../../rtl/jbf_demod.sv
../../rtl/jbf_demod_nco.sv
../../rtl/jbf_sincos.sv
../../rtl/jbf_echo.sv
../../rtl/jbf_echo_lane.sv
jbf_formal_demod_lane.sv
jbf_formal_ram.sv
jbf_formal_sched.sv
jbf_formal_write.sv
jbf_formal_ring.sv
