module lbn_cpl_tracker_stray_tb;
  timeunit 1ns; timeprecision 1ps;

  lbn_cpl_tracker_tb #(.ONLY_CASE(2)) u_tb ();
endmodule
