+incdir+rtl
rtl/tsr_ram_1rw.v
rtl/tsr_ram_1r1w.v
rtl/tsr_apb_regs.v
rtl/tsr_job_queue.v
rtl/tsr_status_fifo.v
rtl/tsr_input.v
rtl/tsr_frame_store.v
rtl/tsr_scheduler.v
rtl/tsr_xsyn_acc.v
rtl/tsr_front_end.v
rtl/tsr_lrb_sorter.v
rtl/tsr_word_buf.v
rtl/tsr_pattern_syn.v
rtl/tsr_locator.v
rtl/tsr_lane_sweep.v
rtl/tsr_alg_lane.v
rtl/tsr_cand_select.v
rtl/tsr_soft_out.v
rtl/tsr_engine.v
rtl/tsr_output.v
rtl/tsr_top.v
