+incdir+${PDC_ROOT}/rtl
${PDC_ROOT}/rtl/pdc_pkg.sv
${PDC_ROOT}/dv/tb/pdc_dram_cfg_pkg.sv
${PDC_ROOT}/dv/tb/pdc_ddr4_pkg.sv
${PDC_ROOT}/dv/tb/pdc_dfi_checker.sv
${PDC_ROOT}/dv/tb/pdc_phy_model.sv
${PDC_ROOT}/dv/unit/models/tb_pdc_models.sv
