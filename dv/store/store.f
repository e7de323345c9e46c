+incdir+rtl
rtl/tsr_ram_1rw.v
rtl/tsr_ram_1r1w.v
rtl/tsr_input.v
rtl/tsr_frame_store.v
rtl/tsr_output.v
-f dv/macros.f
rtl/sva/tsr_input_order_sva.sv
rtl/sva/tsr_store_sva.sv
rtl/sva/tsr_ram_1rw_sva.sv
dv/store/tb_store.sv
