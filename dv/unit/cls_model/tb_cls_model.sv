// ============================================================================
// tb_cls_model.sv : reduced classifier bench shared by its tests
// ============================================================================

module tb_cls_model;

  // Only the test named by +bench runs. The others wait for an enable that
  // never comes, and their test code reaches the one environment upward.
  string bench;
  bit    barrier_enable;
  bit    barrier_queue_enable;
  bit    profile_enable;
  bit    random_enable;
  bit    rate_enable;
  bit    verdict_enable;

  initial begin
    if (!$value$plusargs("bench=%s", bench)) $fatal(1, "no +bench given");
    case (bench)
      "cls_barrier":       barrier_enable = 1'b1;
      "cls_barrier_queue": barrier_queue_enable = 1'b1;
      "cls_profile":       profile_enable = 1'b1;
      "cls_random":        random_enable = 1'b1;
      "cls_rate":          rate_enable = 1'b1;
      "cls_verdict":       verdict_enable = 1'b1;
      default:             $fatal(1, "unknown bench %s", bench);
    endcase
  end

  tb_cls_env u_env ();

  tb_cls_barrier u_barrier (.enable(barrier_enable));
  tb_cls_barrier_queue u_barrier_queue (.enable(barrier_queue_enable));
  tb_cls_profile u_profile (.enable(profile_enable));
  tb_cls_random u_random (.enable(random_enable));
  tb_cls_rate u_rate (.enable(rate_enable));
  tb_cls_verdict u_verdict (.enable(verdict_enable));

endmodule
