module lbn_cpl_tracker_reuse_tb;
  timeunit 1ns; timeprecision 1ps;

  lbn_cpl_tracker_tb #(.ONLY_CASE(3)) u_tb ();
endmodule
