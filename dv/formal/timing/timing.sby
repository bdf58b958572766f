# =============================================================================
# timing.sby : legality proof of the timing tracker
# =============================================================================
#
# Unbounded proof by k-induction of depth 8 at the fixed small timing set of
# pdc_timing_fv.sv (CL 5 with read DBI, CWL 4, tRCD 3, tRP 3, tRAS 7, tRC 10
# and the rest as listed there): x16 devices with one rank (r1) and two (r2),
# and x8 devices, four bank groups, with one rank (x8). Depth 8 clocks covers
# the longest distance of that set, 11 memory clocks, so a counter that
# disagrees with the shadow ages shows up inside the window.

[tasks]
r1
r2
x8

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
r1: read_slang -D PDC_ASSERT_ON -D FORMAL -I . pdc_pkg.sv pdc_timing_pkg.sv pdc_timing_count.sv pdc_timing_bank.sv pdc_timing_rank.sv pdc_timing_mask.sv pdc_timing_hold.sv pdc_timing.sv pdc_timing_props.sv pdc_timing_fv.sv --top pdc_timing_fv -G RANKS=1
r2: read_slang -D PDC_ASSERT_ON -D FORMAL -I . pdc_pkg.sv pdc_timing_pkg.sv pdc_timing_count.sv pdc_timing_bank.sv pdc_timing_rank.sv pdc_timing_mask.sv pdc_timing_hold.sv pdc_timing.sv pdc_timing_props.sv pdc_timing_fv.sv --top pdc_timing_fv -G RANKS=2
x8: read_slang -D PDC_ASSERT_ON -D FORMAL -I . pdc_pkg.sv pdc_timing_pkg.sv pdc_timing_count.sv pdc_timing_bank.sv pdc_timing_rank.sv pdc_timing_mask.sv pdc_timing_hold.sv pdc_timing.sv pdc_timing_props.sv pdc_timing_fv.sv --top pdc_timing_fv -G RANKS=1 -G DEVICE_WIDTH=8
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
