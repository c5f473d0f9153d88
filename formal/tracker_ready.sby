[tasks]
prove_spacing6
prove_spacing4
queued_spacing4
refused_spacing3

[options]
prove_spacing6: mode prove
prove_spacing4: mode prove
queued_spacing4: mode cover
queued_spacing4: depth 16
refused_spacing3: mode cover
refused_spacing3: depth 48

[engines]
prove_spacing6: abc pdr
prove_spacing4: abc pdr
queued_spacing4: smtbmc bitwuzla
refused_spacing3: smtbmc bitwuzla

[script]
prove_spacing6: read_slang -D SYNTHESIS cmr_pkg.sv cmr_crc_tracker.sv tracker_ready.sv --top cmr_tracker_ready_fv -G SPACING=6
prove_spacing4: read_slang -D SYNTHESIS cmr_pkg.sv cmr_crc_tracker.sv tracker_ready.sv --top cmr_tracker_ready_fv -G SPACING=4
queued_spacing4: read_slang -D SYNTHESIS cmr_pkg.sv cmr_crc_tracker.sv tracker_ready.sv --top cmr_tracker_ready_fv -G SPACING=4
refused_spacing3: read_slang -D SYNTHESIS cmr_pkg.sv cmr_crc_tracker.sv tracker_ready.sv --top cmr_tracker_ready_fv -G SPACING=3 -G REFUSE=1
prep -top cmr_tracker_ready_fv
memory_map
opt_clean

[files]
rtl/common/cmr_pkg.sv
rtl/scl/cmr_crc_tracker.sv
formal/tracker_ready.sv
