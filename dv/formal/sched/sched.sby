# =============================================================================
# sched.sby : local bounds behind the scheduler age bound
# =============================================================================
#
# gap and order are unbounded proofs with the registered stage-2 command cut
# free, so they hold for every command sequence of the shape that the shape
# task proves on the full design. turns is the same cut model checked to
# depth 30, because abc pdr did not finish it in 15 minutes. service runs on
# the full design and has not finished.
#
# phases and hit split the holder service by the state of the holder's bank.
# They run k-induction on the full design, because abc pdr gave no result on
# either phase in 15 minutes, and assert the helper invariants in the same
# run. hit has not been proved and stays outside the formal target.
# phases runs its base case and induction as two processes of about ten
# minutes each, so on two loaded cores it gets 30 minutes.
#
# narrow checks the miss and closed phases from reset with every request in
# bank 0 of bank group 0. It restricts the environment only, so it reaches a
# planted fault of the phases at a depth that the base case of phases does
# not finish.

[tasks]
cover
phases
hit
narrow
shape
service
gap
turns
order

[options]
cover: mode cover
cover: depth 30
shape: mode prove
service: mode prove
service: depth 40
gap: mode prove
turns: mode bmc
turns: depth 30
order: mode prove
phases: mode prove
phases: depth 14
hit: mode prove
hit: depth 24
narrow: mode bmc
narrow: depth 24
service: timeout 3600
cover: timeout 900
shape: timeout 900
gap: timeout 900
turns: timeout 900
order: timeout 900
phases: timeout 1800
hit: timeout 900
narrow: timeout 900

[engines]
cover: smtbmc yices
shape: abc pdr
service: smtbmc yices
gap: abc pdr
turns: abc bmc3
order: abc pdr
phases: smtbmc yices
hit: smtbmc yices
narrow: abc bmc3

[script]
cover: read_slang --threads 1 -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=0
shape: read_slang --threads 1 -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=0
service: read_slang --threads 1 -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=25
gap: read_slang --threads 1 -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=2 -G FREE_ISSUE=1
turns: read_slang --threads 1 -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=4 -G FREE_ISSUE=1
order: read_slang --threads 1 -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=8 -G FREE_ISSUE=1
phases: read_slang --threads 1 -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=112
hit: read_slang --threads 1 -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=240
narrow: read_slang --threads 1 -D FORMAL -I . pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_queue.sv pdc_sched_banks.sv pdc_sched_merge.sv pdc_sched_dir.sv pdc_sched_stage2.sv pdc_sched.sv pdc_sched_fv_pkg.sv pdc_sched_fv.sv --top pdc_sched_fv -G CHECKS=96 -G NARROW=1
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
