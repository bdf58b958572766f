+incdir+${PDC_ROOT}/rtl
${PDC_ROOT}/rtl/pdc_pkg.sv
${PDC_ROOT}/rtl/pdc_datapath.sv
${PDC_ROOT}/dv/unit/datapath/tb_pdc_datapath.sv
