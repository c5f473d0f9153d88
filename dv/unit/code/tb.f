-f rtl/code/code.f
dv/unit/code/tb_code.sv
