module lbn_cpl_tracker_deadline_tb;
  timeunit 1ns; timeprecision 1ps;

  lbn_cpl_tracker_tb #(.ONLY_CASE(1)) u_tb ();
endmodule
