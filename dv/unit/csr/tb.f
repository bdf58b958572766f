+incdir+${PDC_ROOT}/rtl
${PDC_ROOT}/rtl/pdc_pkg.sv
${PDC_ROOT}/rtl/pdc_csr.sv
${PDC_ROOT}/dv/unit/csr/tb_pdc_csr.sv
${PDC_ROOT}/dv/unit/csr/pdc_regs_dpi.c
