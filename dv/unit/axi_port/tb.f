+incdir+${PDC_ROOT}/rtl
${PDC_ROOT}/rtl/pdc_pkg.sv
${PDC_ROOT}/rtl/pdc_axi_port_pkg.sv
${PDC_ROOT}/rtl/lib/pdc_ram_1p.sv
${PDC_ROOT}/rtl/lib/pdc_fifo.sv
${PDC_ROOT}/rtl/pdc_axi_port_lowest.sv
${PDC_ROOT}/rtl/pdc_axi_port_split.sv
${PDC_ROOT}/rtl/pdc_axi_port_slots.sv
${PDC_ROOT}/rtl/pdc_axi_port_stats.sv
${PDC_ROOT}/rtl/pdc_axi_port_buffer.sv
${PDC_ROOT}/rtl/pdc_axi_port_rd_table.sv
${PDC_ROOT}/rtl/pdc_axi_port_rd_seq.sv
${PDC_ROOT}/rtl/pdc_axi_port_rd_out.sv
${PDC_ROOT}/rtl/pdc_axi_port_rd.sv
${PDC_ROOT}/rtl/pdc_axi_port_wr.sv
${PDC_ROOT}/rtl/pdc_axi_port.sv
${PDC_ROOT}/dv/unit/axi_port/tb_pdc_axi_port.sv
