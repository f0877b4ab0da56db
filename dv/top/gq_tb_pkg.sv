// The classes mix 32-bit counts with 64-bit cycle numbers, constructors take arguments named
// after the members they set, and model calls return outputs that a caller may not need. Lint
// does not follow members that other classes set through a handle.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off UNUSEDSIGNAL */
package gq_tb_pkg;
  `include "gq_model.svh"

  // REGISTER HEADER
  import "DPI-C" function int gq_reg(
    string name,
    int index
  );
  import "DPI-C" function int gq_field(string name);
  import "DPI-C" function int gq_field_get(
    string name,
    int value
  );
  import "DPI-C" function int gq_bank_addr_value(
    int bank,
    int row,
    int word
  );
  import "DPI-C" function int gq_norm_scl_value(
    int scale,
    int shift
  );

  `include "gq_log.svh"
  `include "gq_regs.svh"
  `include "gq_event.svh"
  `include "gq_record.svh"
  `include "gq_image.svh"
  `include "gq_scoreboard.svh"
  `include "gq_apb_master.svh"
  `include "gq_apb_step.svh"
  `include "gq_stream_driver.svh"
  `include "gq_timing_receiver.svh"
  `include "gq_axi_memory.svh"
  `include "gq_permit_monitor.svh"
  `include "gq_ready_monitor.svh"
  `include "gq_env.svh"
  `include "gq_tests.svh"
  `include "gq_tests_feature.svh"
  `include "gq_tests_ctrl.svh"
  `include "gq_tests_upset.svh"
  `include "gq_tests_cover.svh"
  `include "gq_tests_review.svh"
  `include "gq_tests_edges.svh"
  `include "gq_tests_seu_single.svh"
  `include "gq_tests_stall.svh"
  `include "gq_tests_breaks.svh"
  `include "gq_tests_reenable.svh"
  `include "gq_tests_stall_partial.svh"
  `include "gq_tests_dma_status.svh"
  `include "gq_tests_trip_burst.svh"
  `include "gq_tests_dbe_bank_loading.svh"
  `include "gq_tests_windows.svh"
  `include "gq_tests_dbe_skew.svh"
  `include "gq_tests_seu_mem.svh"
  `include "gq_tests_seu_port.svh"
endpackage
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */
/* verilator lint_on WIDTHEXPAND */
