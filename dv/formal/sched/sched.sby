# =============================================================================
# sched.sby : age bound of the scheduler at queue depth 4
# =============================================================================
#
# Bounded proof, 48 clocks from reset: no queue entry stays longer than 44
# clocks. Queue depth 4, one rank of x16 devices, one merge slot, DM on, age
# limits 4, WriteBurstLimit 4 and TurnClocks 8. Every legality bit of
# legal_next is low for at most 3 clocks in a row and legal_now follows it one
# clock later. No real-time reads, no maintenance, read FIFO always ready.

[options]
mode bmc
depth 48

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv.sv --top pdc_sched_fv
prep -top pdc_sched_fv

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
${PDC_ROOT}/dv/formal/sched/pdc_sched_fv.sv
