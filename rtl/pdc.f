+incdir+${PDC_ROOT}/rtl
${PDC_ROOT}/rtl/pdc_pkg.sv
${PDC_ROOT}/rtl/lib/pdc_ram_1p.sv
${PDC_ROOT}/rtl/lib/pdc_fifo.sv
${PDC_ROOT}/rtl/pdc_axi_port.sv
${PDC_ROOT}/rtl/pdc_map_arb.sv
${PDC_ROOT}/rtl/pdc_sched.sv
${PDC_ROOT}/rtl/pdc_timing.sv
${PDC_ROOT}/rtl/pdc_maint_refresh.sv
${PDC_ROOT}/rtl/pdc_maint.sv
${PDC_ROOT}/rtl/pdc_datapath.sv
${PDC_ROOT}/rtl/pdc_dfi_window.sv
${PDC_ROOT}/rtl/pdc_dfi.sv
${PDC_ROOT}/rtl/pdc_csr.sv
${PDC_ROOT}/rtl/pdc_top.sv
