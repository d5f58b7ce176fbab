dv/unit/fence/tb_slice_pwr.sv
