+incdir+${PDC_ROOT}/rtl
${PDC_ROOT}/rtl/pdc_pkg.sv
${PDC_ROOT}/rtl/pdc_axi_port_pkg.sv
${PDC_ROOT}/rtl/pdc_sched_pkg.sv
${PDC_ROOT}/rtl/lib/pdc_ram_1p.sv
${PDC_ROOT}/rtl/lib/pdc_fifo.sv
${PDC_ROOT}/rtl/pdc_axi_port_lowest.sv
${PDC_ROOT}/rtl/pdc_axi_port_slots.sv
${PDC_ROOT}/rtl/pdc_axi_port_split.sv
${PDC_ROOT}/rtl/pdc_axi_port_stats.sv
${PDC_ROOT}/rtl/pdc_axi_port_buffer.sv
${PDC_ROOT}/rtl/pdc_axi_port_rd_table.sv
${PDC_ROOT}/rtl/pdc_axi_port_rd_seq.sv
${PDC_ROOT}/rtl/pdc_axi_port_rd_out.sv
${PDC_ROOT}/rtl/pdc_axi_port_rd.sv
${PDC_ROOT}/rtl/pdc_axi_port_wr.sv
${PDC_ROOT}/rtl/pdc_axi_port.sv
${PDC_ROOT}/rtl/pdc_map_arb.sv
${PDC_ROOT}/rtl/pdc_sched_banks.sv
${PDC_ROOT}/rtl/pdc_sched_queue.sv
${PDC_ROOT}/rtl/pdc_sched_merge.sv
${PDC_ROOT}/rtl/pdc_sched_dir.sv
${PDC_ROOT}/rtl/pdc_sched_stage2.sv
${PDC_ROOT}/rtl/pdc_sched.sv
${PDC_ROOT}/rtl/pdc_timing_pkg.sv
${PDC_ROOT}/rtl/pdc_timing_count.sv
${PDC_ROOT}/rtl/pdc_timing_bank.sv
${PDC_ROOT}/rtl/pdc_timing_rank.sv
${PDC_ROOT}/rtl/pdc_timing_mask.sv
${PDC_ROOT}/rtl/pdc_timing_hold.sv
${PDC_ROOT}/rtl/pdc_timing.sv
${PDC_ROOT}/rtl/pdc_maint_refresh.sv
${PDC_ROOT}/rtl/pdc_maint.sv
${PDC_ROOT}/rtl/pdc_datapath.sv
${PDC_ROOT}/rtl/pdc_dfi_window.sv
${PDC_ROOT}/rtl/pdc_dfi_rd.sv
${PDC_ROOT}/rtl/pdc_dfi.sv
${PDC_ROOT}/rtl/pdc_csr.sv
${PDC_ROOT}/rtl/pdc_top.sv
