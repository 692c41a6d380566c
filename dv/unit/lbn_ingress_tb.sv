`timescale 1ps / 1ps

module lbn_ingress_tb;

  localparam int ClkPeriod = 1875;
  localparam int WatchdogCycles = 200000;

  logic       clk;
  logic [1:0] done;
  int         cycles;

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  lbn_ingress_harness #(
      .NAME       ("firewall"),
      .FIREWALL_EN(1'b1),
      .SEED       (32'd101)
  ) u_firewall (
      .clk (clk),
      .done(done[0])
  );

  lbn_ingress_harness #(
      .NAME       ("no_firewall"),
      .FIREWALL_EN(1'b0),
      .SEED       (32'd202)
  ) u_no_firewall (
      .clk (clk),
      .done(done[1])
  );

  initial begin
    cycles = 0;
    while (done != '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WatchdogCycles) begin
        $display("FAIL lbn_ingress_tb: watchdog");
        $fatal(1, "watchdog");
      end
    end
    $display("PASS lbn_ingress_tb");
    $finish;
  end

endmodule
