+incdir+rtl
pnr/tsr_det_one_stage.vh
-f rtl/tsr_det.f
