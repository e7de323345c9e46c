rtl/sva/tsr_engine_sva.sv
rtl/sva/tsr_front_sva.sv
rtl/sva/tsr_apb_sva.sv
rtl/sva/tsr_host_sva.sv
rtl/sva/tsr_lane_sva.sv
rtl/sva/tsr_sched_sva.sv
rtl/sva/tsr_input_order_sva.sv
rtl/sva/tsr_store_sva.sv
rtl/sva/tsr_ram_1rw_sva.sv
rtl/sva/tsr_job_queue_fv_twin_sva.sv
rtl/sva/tsr_sched_fv_twin_sva.sv
