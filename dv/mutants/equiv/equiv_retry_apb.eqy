# Structural equivalence of the retry engine's APB registers and a mutated copy
[gold]
read_slang -I gold gold/tsr_retry_apb_regs.v gold/tsr_retry_fifo.v --top tsr_retry_apb_regs
prep -flatten -top tsr_retry_apb_regs

[gate]
read_slang -I mutant mutant/tsr_retry_apb_regs.v mutant/tsr_retry_fifo.v --top tsr_retry_apb_regs_mutant
prep -flatten -top tsr_retry_apb_regs_mutant
rename tsr_retry_apb_regs_mutant tsr_retry_apb_regs

[strategy sat]
use sat
depth 1
