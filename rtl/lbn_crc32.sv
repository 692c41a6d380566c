module lbn_crc32 (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  logic         in_first,
    input  logic [511:0] in_data,
    output logic         out_valid,
    output logic [ 31:0] out_crc
);

  localparam int DataW = 512;
  localparam int CrcW = 32;
  localparam int TermW = DataW + CrcW;
  localparam logic [CrcW-1:0] Poly = 32'hEDB88320;
  localparam logic [CrcW-1:0] Seed = 32'hFFFFFFFF;
  localparam int SkipLo = 96;
  localparam int SkipHi = 128;
  localparam logic [1:0] LastBeat = 2'd3;

  typedef logic [CrcW-1:0][TermW-1:0] matrix_t;

  // row j of the matrix marks the terms of {data, crc} that XOR into crc bit
  // j after one beat. It is built by running the bit-serial reflected CRC on
  // term masks instead of values, which elaborates to a constant.
  function automatic matrix_t fold_matrix(input int skip_lo, input int skip_hi);
    matrix_t             rows;
    matrix_t             poly_rows;
    logic    [TermW-1:0] feedback;
    for (int j = 0; j < CrcW; j++) begin
      rows[j]      = TermW'(1) << j;
      poly_rows[j] = Poly[j] ? '1 : '0;
    end
    for (int i = 0; i < DataW; i++) begin
      if (i < skip_lo || i >= skip_hi) begin
        feedback = rows[0] ^ (TermW'(1) << (CrcW + i));
        rows = (rows >> TermW) ^ (poly_rows & {CrcW{feedback}});
      end
    end
    return rows;
  endfunction

  function automatic logic [CrcW-1:0] crc_fold(input matrix_t rows, input logic [TermW-1:0] terms);
    logic [CrcW-1:0] crc;
    for (int j = 0; j < CrcW; j++) begin
      crc[j] = ^(rows[j] & terms);
    end
    return crc;
  endfunction

  // flit bytes 12 to 15 hold the crc and are left out of beat 0
  localparam matrix_t FirstRows = fold_matrix(SkipLo, SkipHi);
  localparam matrix_t NextRows = fold_matrix(0, 0);

  logic [CrcW-1:0] crc_q;
  logic [CrcW-1:0] crc_first;
  logic [CrcW-1:0] crc_later;
  logic [CrcW-1:0] crc_next;
  logic [     1:0] beat_q;
  logic            out_valid_q;
  logic            last_beat;

  assign crc_first = crc_fold(FirstRows, {in_data, Seed});
  assign crc_later = crc_fold(NextRows, {in_data, crc_q});
  assign crc_next  = in_first ? crc_first : crc_later;
  assign last_beat = in_valid && !in_first && (beat_q == LastBeat);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      crc_q <= crc_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (in_valid) begin
      beat_q <= in_first ? 2'd1 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= last_beat;
    end
  end

  assign out_valid = out_valid_q;
  assign out_crc   = ~crc_q;

endmodule
