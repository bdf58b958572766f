+incdir+${PDC_ROOT}/rtl
${PDC_ROOT}/rtl/pdc_pkg.sv
${PDC_ROOT}/rtl/pdc_timing_pkg.sv
${PDC_ROOT}/rtl/pdc_timing_count.sv
${PDC_ROOT}/rtl/pdc_timing_bank.sv
${PDC_ROOT}/rtl/pdc_timing_rank.sv
${PDC_ROOT}/rtl/pdc_timing_mask.sv
${PDC_ROOT}/rtl/pdc_timing_hold.sv
${PDC_ROOT}/rtl/pdc_timing.sv
${PDC_ROOT}/dv/formal/timing/pdc_timing_props.sv
${PDC_ROOT}/dv/unit/timing/tb_timing_pkg.sv
${PDC_ROOT}/dv/unit/timing/tb_pdc_timing.sv
