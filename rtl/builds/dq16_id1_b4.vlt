`verilator_config

// Merge slot vectors are MergeSlotsMax wide, so a one-slot build leaves slots
// 1 to 3 tied off and unread
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pdc_sched_merge.sv" -match "*'owner_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pdc_sched_merge.sv" -match "*'owner_privileged_q'*"
