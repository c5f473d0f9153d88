[gold]
read_slang rtl/common/cmr_pkg.sv rtl/regs/cmr_regs.sv --top cmr_regs
prep -top cmr_regs

[gate]
read_slang rtl/common/cmr_pkg.sv build/eqy/m41/mutant/cmr_regs.sv --top cmr_regs
prep -top cmr_regs

# One partition per bit of these words took 1,991 partitions
[partition *]
merge o_active shadow_r
merge o_active active_r
merge o_generation count_r
merge count_inc addr_index
merge shadow_word o_prdata
merge word read_index

[strategy sat]
use sat
depth 1
timeout 300

[strategy sby]
use sby
depth 1
engine abc pdr
