# The unit's own logic, with its descrambler and LLR buffers as black boxes.
# Both designs instantiate the same two sub-units, so the proof compares
# every input they get. The assertions are left out because the front end
# does not read them.
[gold]
read_slang --ignore-assertions --blackboxed-module cmr_rate_gold --blackboxed-module cmr_rate_llr_buf rtl/common/cmr_pkg.sv rtl/common/cmr_pbch_pkg.sv rtl/common/cmr_const_pkg.sv rtl/rate/cmr_rate_gold.sv rtl/rate/cmr_rate_llr_buf.sv rtl/rate/cmr_rate_recovery.sv --top cmr_rate_recovery
prep -top cmr_rate_recovery

[gate]
read_slang --ignore-assertions --blackboxed-module cmr_rate_gold --blackboxed-module cmr_rate_llr_buf rtl/common/cmr_pkg.sv rtl/common/cmr_pbch_pkg.sv rtl/common/cmr_const_pkg.sv rtl/rate/cmr_rate_gold.sv rtl/rate/cmr_rate_llr_buf.sv build/eqy/m27/mutant/cmr_rate_recovery.sv --top cmr_rate_recovery
prep -top cmr_rate_recovery

# These two took one partition per bit, 1,024 in all
[partition *]
merge short_y fill

[strategy sat]
use sat
depth 1
timeout 300

[strategy sby]
use sby
depth 1
engine abc pdr
