# Equivalence of the read detector's APB registers and a mutated copy under the APB protocol
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I gold gold/tsr_det_apb_regs.v gold/tsr_det_fifo.v mutant/tsr_det_apb_regs.v mutant/tsr_det_fifo.v tsr_fv_apb_equiv.sv --top tsr_fv_apb_equiv
prep -top tsr_fv_apb_equiv

[files]
gold/tsr_det_defs.vh gold/tsr_det_defs.vh
gold/tsr_det_apb_regs.v gold/tsr_det_apb_regs.v
gold/tsr_det_fifo.v gold/tsr_det_fifo.v
mutant/tsr_det_defs.vh mutant/tsr_det_defs.vh
mutant/tsr_det_apb_regs.v mutant/tsr_det_apb_regs.v
mutant/tsr_det_fifo.v mutant/tsr_det_fifo.v
tsr_fv_apb_equiv.sv
