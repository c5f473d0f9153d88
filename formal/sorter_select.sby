[tasks]
list2
list4
list8

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
list2: read_slang -D SYNTHESIS cmr_pkg.sv cmr_path_sorter.sv sorter_select.sv --top cmr_sorter_formal -G LIST=2
list4: read_slang -D SYNTHESIS cmr_pkg.sv cmr_path_sorter.sv sorter_select.sv --top cmr_sorter_formal -G LIST=4
list8: read_slang -D SYNTHESIS cmr_pkg.sv cmr_path_sorter.sv sorter_select.sv --top cmr_sorter_formal -G LIST=8
prep -top cmr_sorter_formal

[files]
rtl/common/cmr_pkg.sv
rtl/scl/cmr_path_sorter.sv
formal/sorter_select.sv
