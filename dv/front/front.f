+incdir+rtl
rtl/tsr_lrb_sorter.v
rtl/tsr_front_end.v
rtl/tsr_word_buf.v
rtl/tsr_pattern_syn.v
rtl/sva/tsr_front_sva.sv
dv/front/tb_front.sv
