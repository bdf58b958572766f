// =============================================================================
// pdc_tb_tests_cfg.sv : random configurations and performance figures
// =============================================================================

package pdc_tb_cfg_tests_pkg;
  import pdc_tb_pkg::*;
  import pdc_tb_env_pkg::*;
  import pdc_tb_tests_pkg::*;
  import pdc_tb_sys_tests_pkg::*;

  // ===========================================================================
  // Factory
  // ===========================================================================

  function automatic pdc_tb_test create_cfg_test(string name, pdc_tb_env env);
    case (name)
      default: return null;
    endcase
  endfunction

endpackage
