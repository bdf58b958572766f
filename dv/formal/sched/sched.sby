# =============================================================================
# sched.sby : local bounds behind the scheduler age bound
# =============================================================================

[tasks]
cover
service
gap
turns
order

[options]
cover: mode cover
cover: depth 20
service: mode prove
gap: mode prove
turns: mode prove
order: mode prove
timeout 900

[engines]
cover: smtbmc yices
service: abc pdr
gap: abc pdr
turns: abc pdr
order: abc pdr

[script]
cover: read_slang -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=0
service: read_slang -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=17
gap: read_slang -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=2 -G FREE_ISSUE=1
turns: read_slang -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=4 -G FREE_ISSUE=1
order: read_slang -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=8 -G FREE_ISSUE=1
prep -top pdc_sched_fv
flatten
gap: cutpoint pdc_sched_fv/w:u_dut.issue
turns: cutpoint pdc_sched_fv/w:u_dut.issue
order: cutpoint pdc_sched_fv/w:u_dut.issue
opt -full
opt_dff -sat
opt_clean

[files]
${PDC_ROOT}/rtl/pdc_assert.svh
${PDC_ROOT}/rtl/pdc_pkg.sv
${PDC_ROOT}/rtl/pdc_sched_pkg.sv
${PDC_ROOT}/rtl/pdc_sched_queue.sv
${PDC_ROOT}/rtl/pdc_sched_banks.sv
${PDC_ROOT}/rtl/pdc_sched_merge.sv
${PDC_ROOT}/rtl/pdc_sched_dir.sv
${PDC_ROOT}/rtl/pdc_sched_stage2.sv
${PDC_ROOT}/rtl/pdc_sched.sv
${PDC_ROOT}/dv/formal/sched/pdc_sched_fv_pkg.sv
${PDC_ROOT}/dv/formal/sched/pdc_sched_fv.sv
