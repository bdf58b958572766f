+incdir+${PDC_ROOT}/rtl
${PDC_ROOT}/rtl/pdc_pkg.sv
${PDC_ROOT}/rtl/pdc_map_arb.sv
${PDC_ROOT}/dv/unit/map_arb/tb_map_arb_pkg.sv
${PDC_ROOT}/dv/unit/map_arb/tb_map_arb_env.sv
${PDC_ROOT}/dv/unit/map_arb/tb_pdc_map_arb.sv
