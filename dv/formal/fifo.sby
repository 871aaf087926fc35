[tasks]
depth4 prove_four
depth8 prove_eight
depth16 prove_sixteen
overflow8 prove_overflow_eight
overflow16 prove_overflow_sixteen

[options]
multiclock on
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_verilog -formal jbf_formal_step.v
prove_four: read_slang --top jbf_formal_fifo -G Depth=4 jbf_afifo.sv jbf_sync.sv jbf_rst_sync.sv jbf_formal_fifo.sv
prove_eight: read_slang --top jbf_formal_fifo -G Depth=8 jbf_afifo.sv jbf_sync.sv jbf_rst_sync.sv jbf_formal_fifo.sv
prove_sixteen: read_slang --top jbf_formal_fifo -G Depth=16 jbf_afifo.sv jbf_sync.sv jbf_rst_sync.sv jbf_formal_fifo.sv
prove_overflow_eight: read_slang --top jbf_formal_fifo -G Depth=8 -G CheckOverflow=1 jbf_afifo.sv jbf_sync.sv jbf_rst_sync.sv jbf_formal_fifo.sv
prove_overflow_sixteen: read_slang --top jbf_formal_fifo -G Depth=16 -G CheckOverflow=1 jbf_afifo.sv jbf_sync.sv jbf_rst_sync.sv jbf_formal_fifo.sv
prep -top jbf_formal_fifo

[files]
../../rtl/jbf_afifo.sv
../../rtl/jbf_sync.sv
../../rtl/jbf_rst_sync.sv
jbf_formal_fifo.sv
jbf_formal_step.v
