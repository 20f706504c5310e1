// =============================================================================
// tb_mon_pkg.sv : lane tests of the monitor
// =============================================================================

`timescale 1ns / 10ps

package tb_mon_pkg;

  import dm_pkg::*;
  import tb_lane_pkg::*;
  import tb_ber_pkg::*;
  import tb_loops_pkg::*;

  class tb_mon;
    tb_env env;
    string test;

    function new(tb_env env);
      this.env = env;
    endfunction

    // -------------------------------------------------------------------------
    // Entry
    // -------------------------------------------------------------------------
    task run(string test);
      this.test = test;
      case (test)
        default: tb_log::error($sformatf("unknown test '%s'", test));
      endcase
    endtask
  endclass

endpackage
