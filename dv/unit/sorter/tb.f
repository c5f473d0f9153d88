dv/tb/cmr_tb_pkg.sv
rtl/common/cmr_pkg.sv
rtl/scl/cmr_path_sorter.sv
dv/unit/sorter/tb_path_sorter.sv
dv/sva/cmr_path_sorter_sva.sv
