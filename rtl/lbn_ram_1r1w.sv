module lbn_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             wr_clk,
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic [WIDTH-1:0] wr_mask,
    input  logic             rd_clk,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  // Arrays up to 4096 bits stay in flops, which is also the largest memory the
  // flow accepts. Larger arrays go to fakeregfile_128x64 tiles.
`ifdef LBN_RAM_MACROS
  localparam int FlopBits = 4096;
  localparam bit UseTiles = DEPTH * WIDTH > FlopBits;
`else
  localparam bit UseTiles = 1'b0;
`endif

  if (!UseTiles) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    // bit-masked write
    always_ff @(posedge wr_clk) begin
      if (wr_en) begin
        for (int i = 0; i < WIDTH; i++) begin
          if (wr_mask[i]) begin
            mem[wr_addr][i] <= wr_data[i];
          end
        end
      end
    end

    // a read that meets a write to the same address returns the old word
    always_ff @(posedge rd_clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end

`ifdef LBN_RAM_MACROS
  if (UseTiles) begin : g_tiles
    localparam int TileDepth = 128;
    localparam int TileWidth = 64;
    localparam int TileAw = 7;
    localparam int Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int PadWidth = Cols * TileWidth;
    localparam int RowW = (AW > TileAw) ? AW - TileAw : 1;

    logic [  TileAw-1:0]               wr_tile_addr;
    logic [  TileAw-1:0]               rd_tile_addr;
    logic [    RowW-1:0]               wr_row;
    logic [    RowW-1:0]               rd_row;
    logic [PadWidth-1:0]               wr_data_pad;
    logic [PadWidth-1:0]               wr_mask_pad;
    logic [    Rows-1:0]               wr_row_en;
    logic [    Rows-1:0]               rd_row_en;
    logic [    Rows-1:0][PadWidth-1:0] tile_rd_data;
    logic [    RowW-1:0]               rd_row_q;
    logic                              rd_fresh_q;
    logic [   WIDTH-1:0]               rd_word;
    logic [   WIDTH-1:0]               rd_hold_q;

    // address split
    if (AW > TileAw) begin : g_rows
      assign wr_tile_addr = wr_addr[TileAw-1:0];
      assign rd_tile_addr = rd_addr[TileAw-1:0];
      assign wr_row = wr_addr[AW-1:TileAw];
      assign rd_row = rd_addr[AW-1:TileAw];
    end else begin : g_one_row
      assign wr_tile_addr = TileAw'(wr_addr);
      assign rd_tile_addr = TileAw'(rd_addr);
      assign wr_row = '0;
      assign rd_row = '0;
    end

    assign wr_data_pad = PadWidth'(wr_data);
    assign wr_mask_pad = PadWidth'(wr_mask);

    // tile array
    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign wr_row_en[row] = wr_en && (wr_row == RowW'(row));
      assign rd_row_en[row] = rd_en && (rd_row == RowW'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeregfile_128x64 u_tile (
            .wclk     (wr_clk),
            .wen_in   (wr_row_en[row]),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_data_pad[col*TileWidth+:TileWidth]),
            .wmask_in (wr_mask_pad[col*TileWidth+:TileWidth]),
            .rclk     (rd_clk),
            .ren_in   (rd_row_en[row]),
            .raddr_in (rd_tile_addr),
            .rdata_out(tile_rd_data[row][col*TileWidth+:TileWidth])
        );
      end
    end

    // read select and hold
    // The tile output is not defined after a cycle without a read, so the last
    // word read is kept here to give the same held rd_data as the flop array.
    // The wrapper has no reset port, and these flops settle on the first read.
    always_ff @(posedge rd_clk) begin
      rd_fresh_q <= rd_en;
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_word = tile_rd_data[rd_row_q][WIDTH-1:0];

    always_ff @(posedge rd_clk) begin
      if (rd_fresh_q) begin
        rd_hold_q <= rd_word;
      end
    end

    assign rd_data = rd_fresh_q ? rd_word : rd_hold_q;
  end
`endif

endmodule
