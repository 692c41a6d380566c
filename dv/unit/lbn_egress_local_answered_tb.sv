`timescale 1ps / 1ps

module lbn_egress_local_answered_tb;
  lbn_egress_local_tb #(.ANSWERED_CASE(1'b1)) u_tb ();
endmodule
