# =============================================================================
# unit.mk : register block unit bench
# =============================================================================

UNIT_TARGETS += unit-csr

CSR_BUILDS         := default p2_d16 p1_d8
CSR_PARAMS_default :=
CSR_PARAMS_p2_d16  := -GPORTS=2 -GQUEUE_DEPTH=16
CSR_PARAMS_p1_d8   := -GPORTS=1 -GQUEUE_DEPTH=8 -GDQ_WIDTH=16

.PHONY: unit-csr unit-csr-names
unit-csr: $(addprefix unit-csr-,$(CSR_BUILDS))

# Every name of the header must reach the bench: each define is named in the
# DPI table, and each constant of that table is read by the bench.
unit-csr-names:
	@missing=""; \
	for name in $$(sed -n 's/^#define \(PDC_[A-Z0-9_]*\).*/\1/p' sw/pdc_regs.h | grep -v '^PDC_REGS_H$$'); do \
	  grep -qw "$$name" dv/unit/csr/pdc_regs_dpi.c || missing="$$missing $$name"; \
	done; \
	for name in $$(sed -n 's/^  {"\([A-Z0-9_]*\)", [A-Z0-9_]*},$$/\1/p' dv/unit/csr/pdc_regs_dpi.c); do \
	  grep -q "\"$$name\"" dv/unit/csr/tb_pdc_csr.sv || missing="$$missing $$name"; \
	done; \
	if [ -n "$$missing" ]; then echo "csr: header names the bench does not check:$$missing"; exit 1; fi

# Verilator records each HDL source as it reads it, so it sees an edit made
# during a build. The DPI object is removed first, because the make that
# Verilator calls would keep it by timestamp.
unit-csr-%: unit-csr-names
	@mkdir -p $(BUILD_DIR)/unit/csr/$*
	@rm -f $(BUILD_DIR)/unit/csr/$*/pdc_regs_dpi.o
	$(VERILATOR) --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal \
	  +define+PDC_ASSERT_ON -f dv/unit/csr/tb.f --top-module tb_pdc_csr $(CSR_PARAMS_$*) \
	  -CFLAGS -I$(PDC_ROOT)/sw $(UNIT_CXX_UNOPTIMIZED) \
	  -Mdir $(BUILD_DIR)/unit/csr/$* -o Vtb_pdc_csr \
	  > $(BUILD_DIR)/unit/csr/$*/build.log 2>&1 || (cat $(BUILD_DIR)/unit/csr/$*/build.log; exit 1)
	$(BUILD_DIR)/unit/csr/$*/Vtb_pdc_csr +verilator+seed+1
