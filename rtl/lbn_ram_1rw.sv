module lbn_ram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 512,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             wr,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en && wr) begin
      mem[addr] <= wr_data;
    end
  end

  // rd_data keeps the last read word through writes and idle cycles
  always_ff @(posedge clk) begin
    if (en && !wr) begin
      rd_data <= mem[addr];
    end
  end

endmodule
