module pzl_egress_test
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
();

  `include "pzl_test_common.svh"

  `include "pzl_test_egress.svh"
  `include "pzl_test_egress_reset.svh"
  `include "pzl_test_reset_ring.svh"

  initial begin
    bit found;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "egress";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("test: %s seed %0d", test_name, seed);
    found = 1'b0;
    dispatch_egress(test_name, found);
    if (!found) dispatch_egress_reset(test_name, found);
    if (!found) dispatch_reset_ring(test_name, found);
    if (!found) begin
      $error("test: unknown test %s", test_name);
      $finish;
    end
  end

endmodule
