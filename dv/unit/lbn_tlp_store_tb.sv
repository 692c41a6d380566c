`timescale 1ps / 1ps

module lbn_tlp_store_tb;

  import lbn_pkg::*;

  localparam int ClkPeriod = 1875;
  localparam int WatchdogCycles = 400000;

  logic       clk;
  logic [5:0] done;
  int         cycles;

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  // ingress sizes with the ingress prefetch depth and the default, egress sizes, and a build
  // without relaxed or ID-based ordering
  lbn_tlp_store_harness #(
      .NAME      ("ingress"),
      .HDR_DEPTH (IngHdrDepth),
      .DATA_SLOTS(IngDataSlots),
      .SEED      (32'd11)
  ) u_ingress (
      .clk (clk),
      .done(done[0])
  );

  lbn_tlp_store_harness #(
      .NAME      ("egress"),
      .HDR_DEPTH (EgrHdrDepth),
      .DATA_SLOTS(EgrDataSlots),
      .SEED      (32'd23)
  ) u_egress (
      .clk (clk),
      .done(done[1])
  );

  lbn_tlp_store_harness #(
      .NAME      ("no_ro_ido"),
      .HDR_DEPTH (IngHdrDepth),
      .DATA_SLOTS(IngDataSlots),
      .RO_EN     (1'b0),
      .IDO_EN    (1'b0),
      .SEED      (32'd37)
  ) u_strict (
      .clk (clk),
      .done(done[2])
  );

  lbn_tlp_store_harness #(
      .NAME      ("egress_seed2"),
      .HDR_DEPTH (EgrHdrDepth),
      .DATA_SLOTS(EgrDataSlots),
      .SEED      (32'd41)
  ) u_egress_2 (
      .clk (clk),
      .done(done[3])
  );

  lbn_tlp_store_harness #(
      .NAME      ("ingress_prefetch"),
      .HDR_DEPTH (IngHdrDepth),
      .DATA_SLOTS(IngDataSlots),
      .PREFETCH  (IngPrefetch),
      .SEED      (32'd53)
  ) u_ingress_prefetch (
      .clk (clk),
      .done(done[4])
  );

  lbn_tlp_store_harness #(
      .NAME          ("ingress_registered_pop"),
      .HDR_DEPTH     (IngHdrDepth),
      .DATA_SLOTS    (IngDataSlots),
      .PREFETCH      (IngPrefetch),
      .POP_REGISTERED(1'b1),
      .SEED          (32'd67)
  ) u_ingress_registered (
      .clk (clk),
      .done(done[5])
  );

  initial begin
    cycles = 0;
    while (done != '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WatchdogCycles) begin
        $display("FAIL lbn_tlp_store_tb: watchdog");
        $fatal(1, "watchdog");
      end
    end
    $display("PASS lbn_tlp_store_tb");
    $finish;
  end

endmodule
