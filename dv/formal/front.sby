[tasks]
cover
sched part
frames part
index part
overflow part

[options]
part: mode prove
cover: mode cover
cover: depth 40

[engines]
part: abc pdr
cover: smtbmc yices

[script]
read_slang --top jbf_formal_front jbf_pkg.sv jbf_formal_afifo.sv jbf_afe.sv jbf_afe_lane.sv jbf_formal_sched.sv jbf_formal_front.sv
prep -top jbf_formal_front
sched: chformal -assert -remove jbf_formal_front/* jbf_formal_front/a_sched_* %d
frames: chformal -assert -remove jbf_formal_front/* jbf_formal_front/a_first_* jbf_formal_front/a_second_* %u %d
index: chformal -assert -remove jbf_formal_front/* jbf_formal_front/g_index* %d
overflow: chformal -assert -remove jbf_formal_front/* jbf_formal_front/a_overflow_* %d

[files]
../../rtl/jbf_pkg.sv
../../rtl/jbf_afe.sv
../../rtl/jbf_afe_lane.sv
jbf_formal_afifo.sv
jbf_formal_sched.sv
jbf_formal_front.sv
