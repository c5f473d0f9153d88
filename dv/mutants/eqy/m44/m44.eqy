# The core's own logic, with its sub-units as black boxes. The mutant's
# select runs two elements past cap_data_r. The front end refuses it unless
# range-oob is a warning, and then drops the elements past the top.
[gold]
read_slang --blackboxed-module cmr_scl_ctrl --blackboxed-module cmr_scl_llr_mem --blackboxed-module cmr_scl_psum --blackboxed-module cmr_scl_pe_array --blackboxed-module cmr_scl_node --blackboxed-module cmr_path_sorter --blackboxed-module cmr_scl_info --blackboxed-module cmr_crc_tracker rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv rtl/models/fakeregfile_32x46.sv rtl/common/cmr_ram_1r1w.sv rtl/scl/cmr_path_sorter.sv rtl/scl/cmr_crc_tracker.sv rtl/scl/cmr_scl_pe_array.sv rtl/scl/cmr_scl_llr_mem.sv rtl/scl/cmr_scl_psum.sv rtl/scl/cmr_scl_node.sv rtl/scl/cmr_scl_info.sv rtl/scl/cmr_scl_ctrl.sv rtl/scl/cmr_scl_core.sv --top cmr_scl_core
prep -top cmr_scl_core

[gate]
read_slang -Wno-error=range-oob --blackboxed-module cmr_scl_ctrl --blackboxed-module cmr_scl_llr_mem --blackboxed-module cmr_scl_psum --blackboxed-module cmr_scl_pe_array --blackboxed-module cmr_scl_node --blackboxed-module cmr_path_sorter --blackboxed-module cmr_scl_info --blackboxed-module cmr_crc_tracker rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv rtl/models/fakeregfile_32x46.sv rtl/common/cmr_ram_1r1w.sv rtl/scl/cmr_path_sorter.sv rtl/scl/cmr_crc_tracker.sv rtl/scl/cmr_scl_pe_array.sv rtl/scl/cmr_scl_llr_mem.sv rtl/scl/cmr_scl_psum.sv rtl/scl/cmr_scl_node.sv rtl/scl/cmr_scl_info.sv rtl/scl/cmr_scl_ctrl.sv build/eqy/m44/mutant/cmr_scl_core.sv --top cmr_scl_core
prep -top cmr_scl_core

# One partition per bit of these words took 1,318 partitions, and one
# partition for the whole core crashed the partitioner. A merge of o_res with
# metric_r, which feeds it, left a partition that neither sat nor abc pdr
# decided within ten minutes, so those two keep one partition per bit.
[partition *]
merge flip_words cap_data_r
merge ev_parent_r ev_bits_r

# sat proves most partitions in seconds but timed out on the wide select of
# i_crc_col, which abc pdr proved in about a minute
[strategy sat]
use sat
depth 1
timeout 60

[strategy sby]
use sby
depth 1
engine abc pdr
