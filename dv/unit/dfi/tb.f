+incdir+${PDC_ROOT}/rtl
${PDC_ROOT}/rtl/pdc_pkg.sv
${PDC_ROOT}/rtl/pdc_timing_pkg.sv
${PDC_ROOT}/rtl/pdc_timing_hold.sv
${PDC_ROOT}/rtl/lib/pdc_fifo.sv
${PDC_ROOT}/rtl/pdc_maint_refresh.sv
${PDC_ROOT}/rtl/pdc_maint.sv
${PDC_ROOT}/rtl/pdc_dfi_window.sv
${PDC_ROOT}/rtl/pdc_dfi_rd.sv
${PDC_ROOT}/rtl/pdc_dfi.sv
${PDC_ROOT}/dv/unit/dfi/tb_pdc_dfi_maint.sv
