dv/gate/tb_gate_aborts.sv
