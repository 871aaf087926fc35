[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top jbf_formal_front jbf_pkg.sv jbf_formal_afifo.sv jbf_afe.sv jbf_afe_lane.sv jbf_formal_front.sv
prep -top jbf_formal_front

[files]
../../rtl/jbf_pkg.sv
../../rtl/jbf_afe.sv
../../rtl/jbf_afe_lane.sv
jbf_formal_afifo.sv
jbf_formal_front.sv
