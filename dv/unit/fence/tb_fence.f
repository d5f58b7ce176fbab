dv/unit/fence/tb_fence.sv
