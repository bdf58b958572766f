# =============================================================================
# timing.sby : legality proof of the timing tracker
# =============================================================================

[tasks]
r1
r2
x8
r1_set2
r2_set2

[options]
mode prove
# The base case must reach the first clock in which a count one memory clock
# short on the longest distance of a set passes a command. Depth 8 reaches
# 13 memory clocks, the longest distance of set 2.
depth 8

[engines]
smtbmc bitwuzla

[script]
r1: read_slang --threads 1 -D PDC_ASSERT_ON -D FORMAL -I . pdc_pkg.sv pdc_timing_pkg.sv pdc_timing_count.sv pdc_timing_bank.sv pdc_timing_rank.sv pdc_timing_mask.sv pdc_timing_hold.sv pdc_timing.sv pdc_timing_props.sv pdc_timing_fv.sv --top pdc_timing_fv -G RANKS=1
r2: read_slang --threads 1 -D PDC_ASSERT_ON -D FORMAL -I . pdc_pkg.sv pdc_timing_pkg.sv pdc_timing_count.sv pdc_timing_bank.sv pdc_timing_rank.sv pdc_timing_mask.sv pdc_timing_hold.sv pdc_timing.sv pdc_timing_props.sv pdc_timing_fv.sv --top pdc_timing_fv -G RANKS=2
x8: read_slang --threads 1 -D PDC_ASSERT_ON -D FORMAL -I . pdc_pkg.sv pdc_timing_pkg.sv pdc_timing_count.sv pdc_timing_bank.sv pdc_timing_rank.sv pdc_timing_mask.sv pdc_timing_hold.sv pdc_timing.sv pdc_timing_props.sv pdc_timing_fv.sv --top pdc_timing_fv -G RANKS=1 -G DEVICE_WIDTH=8
r1_set2: read_slang --threads 1 -D PDC_ASSERT_ON -D FORMAL -I . pdc_pkg.sv pdc_timing_pkg.sv pdc_timing_count.sv pdc_timing_bank.sv pdc_timing_rank.sv pdc_timing_mask.sv pdc_timing_hold.sv pdc_timing.sv pdc_timing_props.sv pdc_timing_fv.sv --top pdc_timing_fv -G RANKS=1 -G TIMING_SET=2
r2_set2: read_slang --threads 1 -D PDC_ASSERT_ON -D FORMAL -I . pdc_pkg.sv pdc_timing_pkg.sv pdc_timing_count.sv pdc_timing_bank.sv pdc_timing_rank.sv pdc_timing_mask.sv pdc_timing_hold.sv pdc_timing.sv pdc_timing_props.sv pdc_timing_fv.sv --top pdc_timing_fv -G RANKS=2 -G TIMING_SET=2
prep -top pdc_timing_fv
flatten
wreduce
opt -fast

[files]
${PDC_ROOT}/rtl/pdc_assert.svh
${PDC_ROOT}/rtl/pdc_pkg.sv
${PDC_ROOT}/rtl/pdc_timing_pkg.sv
${PDC_ROOT}/rtl/pdc_timing_count.sv
${PDC_ROOT}/rtl/pdc_timing_bank.sv
${PDC_ROOT}/rtl/pdc_timing_rank.sv
${PDC_ROOT}/rtl/pdc_timing_mask.sv
${PDC_ROOT}/rtl/pdc_timing_hold.sv
${PDC_ROOT}/rtl/pdc_timing.sv
${PDC_ROOT}/dv/formal/timing/pdc_timing_props.sv
${PDC_ROOT}/dv/formal/timing/pdc_timing_fv.sv
