[options]
multiclock on
mode prove

[engines]
abc pdr

[script]
read_slang --top jbf_formal_fifo -G Depth=4 jbf_afifo.sv jbf_sync.sv jbf_rst_sync.sv jbf_formal_fifo.sv
prep -top jbf_formal_fifo

[files]
../../rtl/jbf_afifo.sv
../../rtl/jbf_sync.sv
../../rtl/jbf_rst_sync.sv
jbf_formal_fifo.sv
