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

  // Arrays up to 4096 bits stay in flops, which is also the largest memory the
  // flow accepts. Larger arrays go to fakeram7_256x256 tiles.
`ifdef LBN_RAM_MACROS
  localparam int FlopBits = 4096;
  localparam bit UseTiles = DEPTH * WIDTH > FlopBits;
`else
  localparam bit UseTiles = 1'b0;
`endif

  if (!UseTiles) begin : g_array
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
  end

`ifdef LBN_RAM_MACROS
  if (UseTiles) begin : g_tiles
    localparam int TileDepth = 256;
    localparam int TileWidth = 256;
    localparam int TileAw = 8;
    localparam int Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int PadWidth = Cols * TileWidth;
    localparam int RowW = (AW > TileAw) ? AW - TileAw : 1;

    logic [  TileAw-1:0]               tile_addr;
    logic [    RowW-1:0]               row_sel;
    logic [PadWidth-1:0]               wr_data_pad;
    logic [    Rows-1:0]               row_en;
    logic [    Rows-1:0][PadWidth-1:0] tile_rd_data;
    logic                              rd_en;
    logic [    RowW-1:0]               rd_row_q;
    logic                              rd_fresh_q;
    logic [   WIDTH-1:0]               rd_word;
    logic [   WIDTH-1:0]               rd_hold_q;

    // address split
    if (AW > TileAw) begin : g_rows
      assign tile_addr = addr[TileAw-1:0];
      assign row_sel   = addr[AW-1:TileAw];
    end else begin : g_one_row
      assign tile_addr = TileAw'(addr);
      assign row_sel   = '0;
    end

    assign wr_data_pad = PadWidth'(wr_data);
    assign rd_en = en && !wr;

    // tile array
    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign row_en[row] = en && (row_sel == RowW'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeram7_256x256 u_tile (
            .clk    (clk),
            .ce_in  (row_en[row]),
            .we_in  (wr),
            .addr_in(tile_addr),
            .wd_in  (wr_data_pad[col*TileWidth+:TileWidth]),
            .rd_out (tile_rd_data[row][col*TileWidth+:TileWidth])
        );
      end
    end

    // read select and hold
    // The macro output is not defined after a write or an idle cycle, so the
    // last word read is kept here. The wrapper has no reset port, and these
    // flops settle on the first read.
    always_ff @(posedge clk) begin
      rd_fresh_q <= rd_en;
      if (rd_en) begin
        rd_row_q <= row_sel;
      end
    end

    assign rd_word = tile_rd_data[rd_row_q][WIDTH-1:0];

    always_ff @(posedge clk) begin
      if (rd_fresh_q) begin
        rd_hold_q <= rd_word;
      end
    end

    assign rd_data = rd_fresh_q ? rd_word : rd_hold_q;
  end
`endif

endmodule
