`verilator_config

// Each unit reads only its own fields of the configuration struct
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pdc_dfi.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pdc_maint_refresh.sv" -match "*'cfg_i'*"

// Row and maintenance commands carry no tag
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pdc_dfi.sv" -match "*'row_cmd_i'*"

// The init handshake is closed by pdc_maint, which sees the same input
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pdc_dfi.sv" -match "*'dfi_init_complete_i'*"

// The scheduler checks the legality of every maintenance command
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pdc_maint.sv" -match "*'legal_now_i'*"

// Rank vectors are RanksMax wide, so one-rank builds leave rank 1 open
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pdc_maint_refresh.sv" -match "Bits of signal are not used: '*_i'[1]"
